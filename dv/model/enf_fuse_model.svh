typedef struct {
  int unsigned       node;
  int unsigned       memory;
  logic [3:0]        mask;
  logic [RowWidth-1:0] address[RepairSlots];
} enf_fuse_record_t;

typedef struct {
  int unsigned         node;
  int unsigned         memory;
  int unsigned         slot;
  logic [RowWidth-1:0] address;
} enf_fuse_merge_t;

typedef enum int {
  FUSE_HEADER_END,
  FUSE_HEADER_BLOCK,
  FUSE_HEADER_CUT,
  FUSE_HEADER_BAD
} enf_fuse_header_e;

// block and record coding of the fuse array
class enf_fuse_codec;
  static function int unsigned slot_width(input int unsigned slot);
    return slot < SpareRows ? RowWidth : ColumnWidth;
  endfunction

  static function int unsigned record_bits(input logic [3:0] mask);
    int unsigned bits = 16;
    for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
      if (mask[slot]) bits += slot_width(slot);
    end
    return bits;
  endfunction

  static function logic [WordWidth-1:0] header_word(input int unsigned length, input bit done);
    enf_fuse_block_header_t header;
    header = '0;
    header.length = FuseAddrWidth'(length);
    header.length_n = ~FuseAddrWidth'(length);
    header.done = done;
    return header;
  endfunction

  static function void put_bits(ref bit stream[$], input logic [31:0] value,
                                input int unsigned width);
    for (int unsigned i = 0; i < width; i++) stream.push_back(value[i]);
  endfunction

  // one record, parity last, optionally with the parity inverted
  static function void put_record(ref bit stream[$], input enf_fuse_record_t record,
                                  input bit bad_parity = 1'b0);
    bit ones;
    int unsigned start = stream.size();
    put_bits(stream, 32'(record.mask), RepairSlots);
    put_bits(stream, {record.node[5:0], record.memory[4:0]}, FuseMemNumWidth);
    for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
      if (record.mask[slot]) put_bits(stream, 32'(record.address[slot]), slot_width(slot));
    end
    ones = 1'b0;
    for (int unsigned i = start; i < stream.size(); i++) ones ^= stream[i];
    stream.push_back(ones ^ bad_parity);
  endfunction

  static function void pack(input bit stream[$], ref logic [WordWidth-1:0] words[$]);
    int unsigned count = (stream.size() + WordWidth - 1) / WordWidth;
    words.delete();
    for (int unsigned i = 0; i < count; i++) words.push_back('0);
    foreach (stream[b]) words[b/WordWidth][b%WordWidth] = stream[b];
  endfunction

  // header word and record words of one block
  static function void encode_block(input enf_fuse_record_t records[$], input bit done,
                                    ref logic [WordWidth-1:0] block[$],
                                    input int bad_parity_record = -1);
    bit stream[$];
    logic [WordWidth-1:0] words[$];
    foreach (records[i]) put_record(stream, records[i], i == bad_parity_record);
    pack(stream, words);
    block.delete();
    block.push_back(header_word(words.size(), done));
    foreach (words[i]) block.push_back(words[i]);
  endfunction

  // kind of a header word at an address, and the words that a walk steps over
  static function enf_fuse_header_e header_kind(input int unsigned address,
                                                input logic [WordWidth-1:0] word);
    enf_fuse_block_header_t header = word;
    if (word == '0) return FUSE_HEADER_END;
    if (header.length_n == ~header.length && header.reserved == '0 &&
        address + header.length < FuseWords) begin
      return FUSE_HEADER_BLOCK;
    end
    if (header.length_n != ~header.length && word[31:16] == '0) return FUSE_HEADER_CUT;
    return FUSE_HEADER_BAD;
  endfunction

  static function int unsigned header_step(input enf_fuse_header_e kind,
                                           input logic [WordWidth-1:0] word);
    enf_fuse_block_header_t header = word;
    case (kind)
      FUSE_HEADER_BLOCK: return 1 + header.length;
      FUSE_HEADER_CUT: return 1;
      default: return 0;
    endcase
  endfunction
endclass

// outcome of a walk of the array, as the loader must see it
class enf_fuse_walk;
  enf_fuse_merge_t merges[$];
  enf_fuse_merge_t doubtful[$];
  int unsigned     end_word;
  bit              load_error;
  bit              header_error;
  int unsigned     words_read;
  int unsigned     words_read_max;
  int unsigned     words_walked;
  int unsigned     merge_reads[$];
  int unsigned     blocks;
  int unsigned     cut_headers;
  bit              read_required[FuseWords];
  bit              read_allowed[FuseWords];

  // A record whose parity fails is not merged, but its slots may already have gone out while its
  // bits arrived, so they are kept as doubtful rather than predicted either way. The words that
  // the loader must read are counted and marked apart from those that it may read. A block ends
  // its reads at the word that holds the last bit of a zero slot mask, or of its last record when
  // fewer than 16 bits remain. The rest of a block with a failed record is accepted read or not,
  // looser than the two further words that the specification allows.
  function void run(input logic [WordWidth-1:0] words[FuseWords], input int unsigned node_count);
    int unsigned address = 0;
    bit merging = 1'b1;
    merges.delete();
    doubtful.delete();
    load_error = 1'b0;
    header_error = 1'b0;
    words_read = 0;
    words_read_max = 0;
    words_walked = 0;
    merge_reads.delete();
    blocks = 0;
    cut_headers = 0;
    end_word = FuseWords;
    foreach (read_required[i]) begin
      read_required[i] = 1'b0;
      read_allowed[i]  = 1'b0;
    end
    while (address < FuseWords) begin
      enf_fuse_block_header_t header = words[address];
      enf_fuse_header_e kind = enf_fuse_codec::header_kind(address, words[address]);
      words_read++;
      words_read_max++;
      words_walked++;
      read_required[address] = 1'b1;
      read_allowed[address] = 1'b1;
      if (kind == FUSE_HEADER_END) begin
        end_word = address;
        return;
      end
      if (kind == FUSE_HEADER_BAD) begin
        header_error = 1'b1;
        end_word = address;
        return;
      end
      if (kind == FUSE_HEADER_CUT) begin
        cut_headers++;
        address++;
        continue;
      end
      blocks++;
      if (header.done && !merging) begin
        words_read_max += header.length;
        for (int unsigned i = 1; i <= header.length; i++) read_allowed[address+i] = 1'b1;
      end
      if (header.done && merging) words_walked += header.length;
      if (header.done && merging) begin
        bit stream[$];
        int unsigned position = 0;
        int unsigned needed = 0;
        int unsigned first_read = words_read;
        bit tail_open = 1'b0;
        for (int unsigned i = 1; i <= header.length && address + i < FuseWords; i++) begin
          for (int unsigned b = 0; b < WordWidth; b++) stream.push_back(words[address+i][b]);
        end
        forever begin
          logic [3:0] mask;
          logic [FuseMemNumWidth-1:0] memory;
          bit ones;
          enf_fuse_merge_t slots[$];
          int unsigned slot_reads[$];
          int unsigned start = position;
          if (stream.size() < position + 16) begin
            needed = position;
            break;
          end
          for (int unsigned i = 0; i < RepairSlots; i++) mask[i] = stream[position+i];
          position += RepairSlots;
          if (mask == '0) begin
            needed = position;
            break;
          end
          for (int unsigned i = 0; i < FuseMemNumWidth; i++) memory[i] = stream[position+i];
          position += FuseMemNumWidth;

          // a record that runs past its block counts as one with bad parity, and the slots whose
          // bits did arrive may already have gone out
          if (stream.size() < start + enf_fuse_codec::record_bits(mask)) begin
            needed = start + RepairSlots;
            for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
              enf_fuse_merge_t merge;
              if (!mask[slot]) continue;
              if (stream.size() < position + enf_fuse_codec::slot_width(slot)) break;
              merge.node = memory[10:5];
              merge.memory = memory[4:0];
              merge.slot = slot;
              merge.address = '0;
              position += enf_fuse_codec::slot_width(slot);
              if (merge.node < node_count) doubtful.push_back(merge);
            end
            load_error = 1'b1;
            merging = 1'b0;
            tail_open = 1'b1;
            break;
          end
          for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
            if (mask[slot]) begin
              enf_fuse_merge_t merge;
              merge.node = memory[10:5];
              merge.memory = memory[4:0];
              merge.slot = slot;
              merge.address = '0;
              for (int unsigned i = 0; i < enf_fuse_codec::slot_width(slot); i++) begin
                merge.address[i] = stream[position+i];
              end
              position += enf_fuse_codec::slot_width(slot);
              if (merge.node < node_count) begin
                slots.push_back(merge);
                slot_reads.push_back(first_read + (position - 1) / WordWidth + 1);
              end
            end
          end
          ones = 1'b0;
          for (int unsigned i = start; i <= position; i++) ones ^= stream[i];
          position++;
          if (ones) begin
            needed = position;
            load_error = 1'b1;
            merging = 1'b0;
            tail_open = 1'b1;
            foreach (slots[i]) doubtful.push_back(slots[i]);
            break;
          end
          foreach (slots[i]) begin
            merges.push_back(slots[i]);
            merge_reads.push_back(slot_reads[i]);
          end
        end
        words_read += (needed + WordWidth - 1) / WordWidth;
        words_read_max += tail_open ? header.length : (needed + WordWidth - 1) / WordWidth;
        for (int unsigned i = 1; i <= header.length; i++) begin
          read_required[address+i] = i <= (needed + WordWidth - 1) / WordWidth;
          read_allowed[address+i]  = tail_open || read_required[address+i];
        end
      end
      address += 1 + header.length;
    end
  endfunction

  // Earliest end of the load, in cycles after its start. Every read takes at least the latency,
  // and each merge goes out no earlier than the answer that brings the last bit of its slot, at
  // most every other cycle and behind the clear of a run-time load, and returns a round trip later.
  function longint shortest(input int unsigned latency, input int unsigned node_count,
                            input bit run_time);
    longint cycles = longint'(words_read) * longint'(latency);
    longint accept = run_time ? 0 : -2;
    foreach (merge_reads[i]) begin
      longint arrival = longint'(merge_reads[i]) * longint'(latency);
      accept = arrival > accept + 2 ? arrival : accept + 2;
    end
    if (merge_reads.size() != 0 && accept + longint'(node_count) + 2 > cycles) begin
      cycles = accept + longint'(node_count) + 2;
    end
    if (run_time && longint'(node_count) + 2 > cycles) cycles = longint'(node_count) + 2;
    return cycles;
  endfunction

  // Latest end: a read of at most the latency and one more cycle per word, and the 768 cycles of
  // parse and control-ring tail that 4,096 cycles leave beside 256 such reads at a latency of 12.
  function longint longest(input int unsigned latency);
    longint cycles = longint'(words_read_max) * (longint'(latency) + 1) + 768;
    return cycles > 4095 ? 4095 : cycles;
  endfunction
endclass

// Cycles of the repair commands: arrival, start and end of each, as windows where the
// specification leaves the cycle open. A command is waiting from the cycle after its arrival to
// its start, and the scheduler holds its grants from the cycle after its arrival to its end.
typedef struct {
  int unsigned code;
  longint      arrival;
  longint      start_min;
  longint      start_max;
  longint      end_min;
  longint      end_max;
} enf_command_span_t;

class enf_command_timing;
  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;
  // the hold may outlast the end by its own register
  localparam longint HoldTail = 2;

  enf_command_span_t spans[$];
  longint idle_cycle;
  bit first_from_reset;

  function void reset();
    spans.delete();
    idle_cycle = -1;
    first_from_reset = 1'b0;
  endfunction

  function int add(input int unsigned code, input longint arrival);
    enf_command_span_t span;
    span.code = code;
    span.arrival = arrival;
    span.start_min = arrival + 1;
    span.start_max = Never;
    span.end_min = arrival + 1;
    span.end_max = Never;
    spans.push_back(span);
    return spans.size() - 1;
  endfunction

  // the test saw no command waiting or running in this cycle
  function void seen_idle(input longint cycle);
    foreach (spans[i]) begin
      if (spans[i].code inside {CTRL_REPAIR_ANALYZE, CTRL_REPAIR_BURN, CTRL_LOAD_FUSE} &&
          spans[i].arrival < cycle && spans[i].end_min > cycle) begin
        $error("fuse model: command %0d that arrived in cycle %0d ended by cycle %0d, %s %0d",
               spans[i].code, spans[i].arrival, cycle, "before its earliest end in cycle",
               spans[i].end_min);
      end
    end
    if (cycle > idle_cycle) idle_cycle = cycle;
    apply_idle();
  endfunction

  function void apply_idle();
    longint cycle = idle_cycle;
    foreach (spans[i]) begin
      if (spans[i].arrival >= cycle) continue;
      if (spans[i].start_max > cycle) spans[i].start_max = cycle;
      if (spans[i].end_max > cycle) spans[i].end_max = cycle;
      if (spans[i].start_min > spans[i].start_max) spans[i].start_min = spans[i].start_max;
      if (spans[i].end_min > spans[i].end_max) spans[i].end_min = spans[i].end_max;
    end
  endfunction

  // commands waiting in a cycle, as FUSE_STATUS and an arriving command see them
  function void level(input longint cycle, output int unsigned value, output bit sure);
    value = 0;
    sure = 1'b1;
    foreach (spans[i]) begin
      if (spans[i].arrival >= cycle) continue;
      if (cycle <= spans[i].start_min) value++;
      else if (cycle <= spans[i].start_max) sure = 1'b0;
    end
  endfunction

  function void busy(input longint cycle, output bit value, output bit sure);
    value = 1'b0;
    sure = 1'b1;
    foreach (spans[i]) begin
      if (spans[i].start_max != Never && cycle > spans[i].start_max + 1 &&
          cycle < spans[i].end_min) begin
        value = 1'b1;
      end else if (cycle >= spans[i].start_min && (spans[i].end_max == Never ||
                                                     cycle <= spans[i].end_max + 2)) begin
        sure = 1'b0;
      end
    end
    if (value) sure = 1'b1;
  endfunction

  function void hold(input longint cycle, output bit value, output bit sure);
    value = 1'b0;
    sure = 1'b1;
    foreach (spans[i]) begin
      // the hold of the load after reset rises with the end of the reset, left open here
      if (i == 0 && first_from_reset && cycle <= spans[i].arrival + 2 &&
          cycle >= spans[i].arrival - 1) begin
        sure = 1'b0;
        continue;
      end
      if (cycle <= spans[i].arrival) continue;
      if (cycle <= spans[i].end_min) value = 1'b1;
      else if (spans[i].end_max == Never || cycle <= spans[i].end_max + HoldTail) sure = 1'b0;
    end
    if (value) sure = 1'b1;
  endfunction

  function bit held(input longint cycle);
    bit value;
    bit sure;
    hold(cycle, value, sure);
    return value || !sure;
  endfunction

  function bit hold_sure(input longint cycle);
    bit value;
    bit sure;
    hold(cycle, value, sure);
    return sure;
  endfunction

  // first cycle after this one in which the hold can change
  function longint hold_change(input longint cycle);
    longint next = Never;
    foreach (spans[i]) begin
      longint edges[3] = '{spans[i].arrival + 1, spans[i].end_min + 1,
                           spans[i].end_max == Never ? Never : spans[i].end_max + HoldTail + 1};
      foreach (edges[e]) if (edges[e] > cycle && edges[e] < next) next = edges[e];
    end
    return next;
  endfunction

  // last cycle in which a command may still hold the grants, Never while one is open
  function longint hold_end();
    longint last = 0;
    foreach (spans[i]) begin
      longint end_cycle = spans[i].end_max == Never ? Never : spans[i].end_max + HoldTail;
      if (end_cycle > last) last = end_cycle;
    end
    return last;
  endfunction
endclass

typedef class enf_ref_model;
typedef class enf_irq_model;

// Fuse status, command queue and array. The repair registers, fused bits, unrepairable flags and
// result stores belong to the memory model of each candidate world, and every command here
// writes them there.
class enf_fuse_model;
  int unsigned     node_count;
  bit              enable_bira;
  enf_ref_model    model;

  // unrepairable flags of the first candidate world, refreshed after every change
  logic [MemPerNode-1:0] unrepairable [MaxNodeCount];
  bit              powered      [MaxNodeCount];

  // fuse status fields
  int unsigned     end_word;
  bit              load_done;
  bit              load_error;
  bit              header_error;
  bit              burn_done;
  bit              burn_error;
  bit              no_space;
  bit              bira_absent;
  bit              node_error;
  int unsigned     command;
  bit              command_known;
  logic [15:0]     overflows;
  logic [15:0]     undefined;
  logic [WordWidth-1:0] analyze[3];
  int unsigned     last_load_reads;
  int unsigned     last_load_reads_min;
  int unsigned     last_load_words_walked;
  int unsigned     last_load_merges;
  bit              last_load_required[FuseWords];
  bit              last_load_allowed[FuseWords];
  longint          load_min_cycles;
  longint          load_max_cycles;
  int unsigned     blocks_burned;
  bit              node_error_open;
  bit              node_error_unsure;
  enf_fuse_record_t last_burned[$];

  // command queue, with the sessions whose grant the waiting commands wait out
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned AnalyzeReads = 4 * MemPerNode;
  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;
  int unsigned     waiting[$];
  int              waiting_span[$];
  logic [MaxNodeCount-1:0] ahead;
  longint          ahead_start[MaxNodeCount];

  // cycles of the commands, and what the run time of each depends on
  enf_command_timing timing;
  longint          span_min_cycles[$];
  longint          span_max_cycles[$];
  int unsigned     pulse_width;
  int unsigned     read_latency_min;
  int unsigned     read_latency_max;
  int unsigned     command_pulses;
  int unsigned     command_reads;
  int unsigned     command_readbacks;
  bit              overflow_unsure;
  bit              burn_refused;
  int unsigned     done_events;
  int unsigned     error_events;
  logic [MaxNodeCount-1:0] refused;

  // the array as the model expects the macro to hold it
  logic [WordWidth-1:0] array[FuseWords];
  logic [WordWidth-1:0] stuck[FuseWords];
  bit              array_known;

  function new(input int unsigned node_count, input bit enable_bira);
    this.node_count = node_count;
    this.enable_bira = enable_bira;
    timing = new();
    pulse_width = 32'hF00;
    read_latency_min = 1;
    read_latency_max = 12;
    foreach (powered[k]) powered[k] = 1'b1;
    foreach (unrepairable[k]) unrepairable[k] = '0;
    core_reset();
  endfunction

  function void core_reset();
    end_word = 0;
    load_done = 1'b0;
    load_error = 1'b0;
    header_error = 1'b0;
    burn_done = 1'b0;
    burn_error = 1'b0;
    no_space = 1'b0;
    // a build without the bira shows bira_absent from reset on
    bira_absent = !enable_bira;
    node_error = 1'b0;
    node_error_unsure = 1'b0;
    command = 0;
    command_known = 1'b0;
    overflows = '0;
    undefined = '0;
    analyze = '{default: '0};
    waiting.delete();
    waiting_span.delete();
    ahead = '0;
    timing.reset();
    span_min_cycles.delete();
    span_max_cycles.delete();
    overflow_unsure = 1'b0;
    pulse_width = 32'hF00;
    refused = '0;
  endfunction

  // node state of the first candidate world, which analyze reads
  function enf_mem_node state(input int unsigned node);
    if (model == null || model.worlds.size() == 0) return null;
    return model.worlds[0].mem[node];
  endfunction

  function void refresh();
    for (int unsigned k = 0; k < node_count; k++) begin
      enf_mem_node node = state(k);
      unrepairable[k] = node == null ? '0 : node.flags();
    end
  endfunction

  function void power(input int unsigned node, input bit on);
    powered[node] = on;
  endfunction

  function logic [WordWidth-1:0] status(input int unsigned queue_level = 0, input bit busy = 1'b0);
    logic [WordWidth-1:0] word = '0;
    word[8:0] = 9'(end_word);
    word[9] = load_done;
    word[10] = load_error;
    word[11] = header_error;
    word[12] = busy;
    word[13] = burn_done;
    word[14] = burn_error;
    word[15] = no_space;
    word[16] = bira_absent;
    word[17] = node_error;
    word[20:18] = 3'(queue_level);
    word[24:21] = 4'(command);
    return word;
  endfunction

  // Bits that the specification leaves open: the command code after the load at reset, and the
  // end and load_done of a load that stopped on a header.
  function logic [WordWidth-1:0] status_care();
    logic [WordWidth-1:0] care = '1;
    if (!command_known) care[24:21] = '0;
    if (node_error_open || node_error_unsure) care[17] = 1'b0;
    if (header_error) begin
      care[8:0] = '0;
      care[9] = 1'b0;
      care[15:13] = '0;
    end
    return care;
  endfunction

  // repair-slot merges with the fused bit, in every candidate world
  function void apply_walk(input enf_fuse_walk walk);
    if (model == null) return;
    foreach (model.worlds[w]) begin
      foreach (walk.merges[i]) begin
        enf_fuse_merge_t merge = walk.merges[i];
        model.worlds[w].mem[merge.node].fuse_merge(merge.memory, merge.slot, merge.address);
      end
      foreach (walk.doubtful[i]) begin
        enf_fuse_merge_t merge = walk.doubtful[i];
        model.worlds[w].mem[merge.node].unsure[merge.memory][merge.slot] = 1'b1;
      end
    end
  endfunction

  // the load at reset
  function void boot();
    core_reset();
    load(array, 1'b0);
  endfunction

  // a run-time load clears the fused slots of every node first
  function void load(input logic [WordWidth-1:0] words[FuseWords], input bit run_time);
    enf_fuse_walk walk = new();
    if (run_time) begin
      for (int unsigned k = 0; k < node_count; k++) clear_fused(k);
    end
    walk.run(words, node_count);
    apply_walk(walk);
    end_word = walk.end_word;
    load_done = !walk.header_error;
    load_error = walk.load_error;
    header_error = walk.header_error;
    last_load_reads = walk.words_read_max;
    last_load_reads_min = walk.words_read;
    last_load_words_walked = walk.words_walked;
    last_load_merges = walk.merges.size();
    last_load_required = walk.read_required;
    last_load_allowed = walk.read_allowed;
    load_min_cycles = walk.shortest(read_latency_min, node_count, run_time);
    load_max_cycles = walk.longest(read_latency_max);
    refresh();
  endfunction

  // the record of a memory that needs repair: pending slots, else enabled slots not yet fused
  function bit needs_repair(input int unsigned node, input int unsigned memory,
                            output enf_fuse_record_t record);
    enf_mem_node state = this.state(node);
    record.node = node;
    record.memory = memory;
    record.mask = '0;
    foreach (record.address[s]) record.address[s] = '0;
    if (state == null || state.flags()[memory]) return 1'b0;
    for (int unsigned s = 0; s < RepairSlots; s++) begin
      if (mem_enable_bira && state.store_slot(memory, s)) begin
        record.mask[s] = 1'b1;
        record.address[s] = RowWidth'(state.store_address(memory, s));
      end else if (state.slot_enabled(memory, s) && !state.fused[memory][s]) begin
        record.mask[s] = 1'b1;
        record.address[s] = RowWidth'(state.slot_address(memory, s));
      end
    end
    return record.mask != '0;
  endfunction

  function void run_analyze(ref enf_fuse_record_t records[$]);
    int unsigned need = 0;
    int unsigned broken = 0;
    int unsigned skipped = 0;
    int unsigned bits = 0;
    int unsigned words;
    records.delete();
    for (int unsigned k = 0; k < node_count; k++) begin
      enf_mem_node state = this.state(k);
      if (!powered[k]) begin
        skipped++;
        node_error = 1'b1;
        continue;
      end
      for (int unsigned m = 0; m < MemPerNode; m++) begin
        enf_fuse_record_t record;
        if (state != null && state.flags()[m]) broken++;
        if (needs_repair(k, m, record)) begin
          records.push_back(record);
          need++;
          bits += enf_fuse_codec::record_bits(record.mask);
        end
      end
    end
    words = (bits == 0) ? 0 : 1 + (bits + WordWidth - 1) / WordWidth;
    analyze[0] = '0;
    analyze[0][11:0] = 12'(need);
    analyze[0][23:12] = 12'(broken);
    analyze[0][30:24] = 7'(skipped);
    analyze[1] = 32'(bits);
    analyze[2] = '0;
    analyze[2][8:0] = 9'(words > 511 ? 511 : words);
    analyze[2][24:16] = 9'(FuseWords - end_word);
  endfunction

  // Burn as the array must end up: header without done, record words in order, each read back,
  // then the done bit. A stuck bit stops the burn at the word that holds it.
  function void run_burn(ref logic [WordWidth-1:0] words[FuseWords],
                         input logic [WordWidth-1:0] stuck[FuseWords],
                         ref enf_fuse_record_t records[$]);
    logic [WordWidth-1:0] block[$];
    int unsigned base = end_word;
    bit failed = 1'b0;
    run_analyze(records);
    last_burned.delete();

    // refused while header_error is set, even with nothing to burn, so burn_done stays clear
    burn_refused = header_error;
    if (header_error) return;
    if (records.size() == 0) begin
      burn_done = 1'b1;
      return;
    end
    enf_fuse_codec::encode_block(records, 1'b0, block);
    if (base + block.size() > FuseWords) begin
      no_space = 1'b1;
      return;
    end
    foreach (block[i]) begin
      logic [WordWidth-1:0] blown = words[base+i] | (block[i] & ~stuck[base+i]);
      words[base+i] = blown;
      command_pulses += $countones(block[i]);
      command_readbacks++;
      if (blown != block[i]) begin
        failed = 1'b1;
        break;
      end
    end
    if (!failed) begin
      logic [WordWidth-1:0] intended = block[0] | 32'h8000_0000;
      words[base] = words[base] | (intended & ~stuck[base]);
      command_pulses++;
      command_readbacks++;
      if (words[base] != intended) failed = 1'b1;
    end

    // the walk after the programming reads the records only of a block with its done bit
    command_reads += failed ? 1 : block.size();
    end_word = walk_burned(words, base);
    blocks_burned++;
    if (failed) begin
      burn_error = 1'b1;
      return;
    end
    burn_done = 1'b1;
    last_burned = records;

    // read back through the load path: each record's merges, then its STORE_REMOVE
    foreach (records[i]) begin
      if (model == null) break;
      foreach (model.worlds[w]) begin
        enf_mem_node node = model.worlds[w].mem[records[i].node];
        for (int unsigned s = 0; s < RepairSlots; s++) begin
          if (records[i].mask[s]) node.fuse_merge(records[i].memory, s, records[i].address[s]);
        end
        node.store_remove(records[i].memory, records[i].mask);
      end
    end
  endfunction

  // the walk over the new block's header after the programming
  function int unsigned walk_burned(input logic [WordWidth-1:0] words[FuseWords],
                                    input int unsigned base);
    enf_fuse_header_e kind = enf_fuse_codec::header_kind(base, words[base]);
    if (kind == FUSE_HEADER_BAD) header_error = 1'b1;
    return base + enf_fuse_codec::header_step(kind, words[base]);
  endfunction

  // command 4, REPAIR action 1 broadcast to every node
  function void soft_repair_all();
    if (model == null) return;
    foreach (model.worlds[w]) begin
      for (int unsigned k = 0; k < node_count; k++) begin
        // a node that is off answers the ACTION write with the error bit
        if (!powered[k]) begin
          node_error = 1'b1;
          continue;
        end
        // whether a refused action answers the broadcast with an error is left open
        if (!model.worlds[w].mem[k].soft_repair_request()) node_error_unsure = 1'b1;
      end
    end
  endfunction

  // REPAIR action 2 of one node
  function void clear_bira(input int unsigned node);
    if (model == null) return;
    foreach (model.worlds[w]) model.worlds[w].mem[node].clear_bira();
    refresh();
  endfunction

  // node register REPAIR_CLEAR
  function void clear_fused(input int unsigned node);
    if (model == null) return;
    foreach (model.worlds[w]) model.worlds[w].mem[node].clear_fused();
  endfunction

  // the whole command, once it has run, in queue order
  function void run_command(input int unsigned code);
    enf_fuse_record_t records[$];
    command = code;
    command_known = 1'b1;
    node_error = 1'b0;
    node_error_unsure = 1'b0;
    command_pulses = 0;
    command_reads = 0;
    command_readbacks = 0;
    case (code)
      CTRL_REPAIR_ANALYZE, CTRL_REPAIR_BURN, CTRL_LOAD_BIRA: begin
        if (!enable_bira) begin
          bira_absent = 1'b1;
          return;
        end
      end
      default: ;
    endcase
    case (code)
      CTRL_REPAIR_ANALYZE: run_analyze(records);
      CTRL_REPAIR_BURN: begin
        burn_done = 1'b0;
        burn_error = 1'b0;
        no_space = 1'b0;
        run_burn(array, stuck, records);
      end
      CTRL_LOAD_FUSE: load(array, 1'b1);
      CTRL_LOAD_BIRA: soft_repair_all();
      default: ;
    endcase
    restart_waiting();
    refresh();
  endfunction

  function bit failed();
    return load_error || header_error || burn_error || no_space || bira_absent || node_error;
  endfunction

  // sessions with memories that hold their grant or still wait for it
  function logic [MaxNodeCount-1:0] open_sessions();
    logic [MaxNodeCount-1:0] nodes = '0;
    for (int unsigned k = 0; k < node_count; k++) begin
      enf_mem_node node = state(k);
      if (node != null && node.session_open && !node.session_empty) nodes[k] = 1'b1;
    end
    return nodes;
  endfunction

  function void undefined_command();
    if (undefined != '1) undefined++;
    error_events++;
  endfunction

  // A repair command that finds the queue empty and no command running waits for the sessions
  // open at that moment. The scheduler grants no session while a command waits or runs, so later
  // sessions queue behind it. The model assumes that every open session then holds its grant,
  // which holds while the sessions stay within the chip-wide cap. The arriving command sees the
  // level from before any start in its own cycle.
  function bit command_arrive(input longint cycle, input int unsigned code);
    int unsigned level;
    bit sure;
    int span;
    plan_commands();
    timing.level(cycle, level, sure);
    if (!sure) begin
      overflow_unsure = 1'b1;
      $display("fuse model: command %0d in cycle %0d meets a start whose cycle is open", code,
               cycle);
    end
    if (level >= QueueDepth) begin
      if (overflows != '1) overflows++;
      error_events++;
      return 1'b0;
    end
    if (waiting.size() == 0 && timing.hold_end() < cycle) begin
      ahead = open_sessions();
      for (int unsigned k = 0; k < node_count; k++) begin
        enf_mem_node node = state(k);
        ahead_start[k] = ahead[k] ? node.session_start : -1;
      end
    end
    span = timing.add(code, cycle);
    span_min_cycles.push_back(shortest_command(code));
    span_max_cycles.push_back(Never);
    waiting.push_back(code);
    waiting_span.push_back(span);
    void'(start_ready());
    plan_commands();
    return 1'b1;
  endfunction

  // the load after reset, a command with no arrival that runs from the first cycle
  function void boot_span(input longint first_cycle, input longint last_cycle);
    int span;
    timing.reset();
    span_min_cycles.delete();
    span_max_cycles.delete();
    span = timing.add(CTRL_LOAD_FUSE, first_cycle - 1);
    timing.spans[span].start_min = first_cycle - 1;
    timing.spans[span].start_max = first_cycle - 1;
    timing.first_from_reset = 1'b1;
    span_min_cycles.push_back(load_min_cycles);
    span_max_cycles.push_back(last_cycle - first_cycle < load_max_cycles ?
                              last_cycle - first_cycle : load_max_cycles);
    plan_commands();
  endfunction

  // Waiting commands run their effects once every session ahead of them has ended in the model,
  // which is when the test has seen it end. Their cycles are planned apart from that.
  function bit start_ready();
    if (waiting.size() == 0) return 1'b0;
    for (int unsigned k = 0; k < node_count; k++) begin
      enf_mem_node node = state(k);
      if (ahead[k] && node != null && node.session_open && node.session_start == ahead_start[k]) begin
        return 1'b0;
      end
    end
    ahead = '0;
    while (waiting.size() != 0) begin
      int span = waiting_span.pop_front();
      run_queued(waiting.pop_front());
      span_min_cycles[span] = shortest_run(timing.spans[span].code);
      span_max_cycles[span] = longest_run(timing.spans[span].code);
    end
    plan_commands();
    return 1'b1;
  endfunction

  // A command runs for at least one control-ring round trip. The pulses and reads of the eFuse
  // macro add their own cycles, and the upper bound covers an analyze of every node.
  function longint shortest_command(input int unsigned code);
    if (!enable_bira && code != CTRL_LOAD_FUSE) return 1;
    if (code == CTRL_REPAIR_ANALYZE || code == CTRL_REPAIR_BURN) return 3 * longint'(node_count);
    return longint'(node_count) + 2;
  endfunction

  // An analyze reads the two result store words and the two repair words of every memory of
  // every node, at most one access every other cycle from its start, and needs the answer of its
  // last read. Nodes that are off are left out, because whether the rest of a node is read after
  // its first error is open. The burn programs nothing before its analyze has ended.
  function longint analyze_cycles();
    longint reads = 0;
    for (int unsigned k = 0; k < node_count; k++) begin
      if (powered[k]) reads += AnalyzeReads;
    end
    if (reads == 0) return longint'(node_count) + 2;
    return 2 * (reads - 1) + longint'(node_count) + 2;
  endfunction

  // A read-back can be strobed in the low cycle after the word's last pulse, so only the rest of
  // its latency counts.
  function longint shortest_run(input int unsigned code);
    longint cycles = shortest_command(code);
    longint width = pulse_width == 0 ? 1 : longint'(pulse_width);
    longint fuse_cycles = longint'(command_pulses) * (width + 1) +
        longint'(command_readbacks) * (longint'(read_latency_min) - 1) +
        longint'(command_reads) * longint'(read_latency_min);
    if (!enable_bira && code != CTRL_LOAD_FUSE) return cycles;
    case (code)
      CTRL_REPAIR_ANALYZE: cycles = analyze_cycles();
      CTRL_REPAIR_BURN: if (!burn_refused) cycles = analyze_cycles() + fuse_cycles;
      CTRL_LOAD_FUSE: cycles = load_min_cycles;
      default: ;
    endcase
    return cycles;
  endfunction

  function longint longest_run(input int unsigned code);
    longint width = pulse_width == 0 ? 1 : longint'(pulse_width);
    if (code == CTRL_LOAD_FUSE) return load_max_cycles;
    return 300 * longint'(node_count) + 6000 + longint'(command_pulses) * (width + 16) +
        longint'(command_reads + command_readbacks) * 26;
  endfunction

  // Cycle windows of every command. A command behind a running one starts once it has finished,
  // with the busy bit low for one cycle between them. One that waits behind no command starts
  // nine cycles after the last grant, or as soon as it arrived when that has passed.
  function void plan_commands();
    foreach (timing.spans[i]) begin
      enf_command_span_t span = timing.spans[i];
      longint low;
      longint high;
      // a start window, once bounded, keeps the state of the queue in which it was found
      if (span.start_max != Never || i == 0 && timing.first_from_reset) begin
        low = span.start_min;
        high = span.start_max;
      end else if (i > 0 && timing.spans[i-1].end_max >= span.arrival) begin
        enf_command_span_t previous = timing.spans[i-1];
        low = previous.end_min > span.arrival ? previous.end_min : span.arrival + 1;
        high = previous.end_max == Never ? Never : previous.end_max + 2;
        if (high != Never && high < span.arrival + 1) high = span.arrival + 1;
      end else begin
        settle_window(span.arrival, low, high);
      end
      if (span.start_max != Never && span.start_max < high) high = span.start_max;
      if (low > high) low = high;
      span.start_min = low;
      span.start_max = high;
      span.end_min = low + span_min_cycles[i];
      span.end_max = (high == Never || span_max_cycles[i] == Never) ? Never :
          high + span_max_cycles[i];
      timing.spans[i] = span;
    end
    timing.apply_idle();
  endfunction

  // The last grant before a command, from the scheduler of the first candidate world: exact for
  // a session whose grant falls at a known cycle, else known only once the session has ended.
  function void settle_window(input longint arrival, output longint low, output longint high);
    enf_irq_model irq;
    longint last_grant = -1;
    bit known = 1'b1;
    low = arrival + 1;
    high = arrival + 9;
    if (model == null || model.worlds.size() == 0) return;
    irq = model.worlds[0].irq;
    for (int unsigned k = 0; k < node_count; k++) begin
      if (irq.grant[k] == 0) continue;
      if (irq.release_at[k] == Never) known = 1'b0;
      else if (irq.release_at[k] - 1 > last_grant) last_grant = irq.release_at[k] - 1;
    end
    if (irq.last_release_exact) begin
      if (irq.last_release - 1 > last_grant) last_grant = irq.last_release - 1;
    end else if (irq.last_release + 8 > high) begin
      high = irq.last_release + 8;
    end
    if (!known) begin
      high = Never;
      return;
    end
    if (last_grant >= arrival) begin
      low = last_grant + 9;
      high = last_grant + 9;
    end else begin
      if (last_grant + 9 > low) low = last_grant + 9;
      if (last_grant + 9 > high) high = last_grant + 9;
    end
  endfunction

  // the test saw no command waiting or running in this cycle
  function void commands_seen_idle(input longint cycle);
    timing.seen_idle(cycle);
  endfunction

  // queue level and busy bit of FUSE_STATUS in a cycle, and whether the model knows them
  function logic [WordWidth-1:0] status_at(input longint cycle);
    int unsigned level;
    bit busy;
    bit sure;
    timing.level(cycle, level, sure);
    timing.busy(cycle, busy, sure);
    return status(level, busy);
  endfunction

  // The model applies a command's effects before the block has finished it, so while any
  // command may still run only the queue level, busy and bira_absent are compared.
  function logic [WordWidth-1:0] status_care_at(input longint cycle);
    logic [WordWidth-1:0] care = status_care();
    int unsigned level;
    bit busy;
    bit sure;
    if (timing.hold_end() >= cycle) begin
      care = '0;
      care[20:18] = '1;
      care[16] = 1'b1;
      care[12] = 1'b1;
    end
    for (longint c = cycle - 2; c <= cycle + 2; c++) begin
      timing.level(c, level, sure);
      if (!sure) care[20:18] = '0;
      timing.busy(c, busy, sure);
      if (!sure) care[12] = 1'b0;
    end
    return care;
  endfunction

  function logic [WordWidth-1:0] command_errors_care();
    return overflow_unsure ? 32'hFFFF_0000 : '1;
  endfunction

  // one command from the queue, with its interrupt events and the nodes that refused it
  function void run_queued(input int unsigned code);
    int unsigned errors[MaxNodeCount];
    for (int unsigned k = 0; k < node_count; k++) begin
      enf_mem_node node = state(k);
      errors[k] = node == null ? 0 : node.error_count;
    end
    run_command(code);
    done_events++;
    if (failed()) error_events++;
    for (int unsigned k = 0; k < node_count; k++) begin
      enf_mem_node node = state(k);
      if (node != null && node.error_count != errors[k]) refused[k] = 1'b1;
    end
  endfunction

  // A core reset cut the burn of this block short. The array must then hold a prefix of the
  // burn's programming order: whole words, part of one word and nothing behind it, with the done
  // bit only on a complete block. A legal array becomes the model's own.
  function bit take_cut_burn(input logic [WordWidth-1:0] observed[FuseWords],
                             input logic [WordWidth-1:0] block[$], output string why);
    int unsigned base = end_word;
    bit partial = 1'b0;
    why = "";
    for (int unsigned i = 0; i < FuseWords; i++) begin
      logic [WordWidth-1:0] intended;
      logic [WordWidth-1:0] allowed;
      if (i < base || i >= base + block.size()) begin
        if (observed[i] != array[i]) begin
          why = $sformatf("word %0d outside the block is %08h, expected %08h", i, observed[i],
                          array[i]);
          return 1'b0;
        end
        continue;
      end
      intended = block[i-base];
      allowed = (i == base) ? intended | 32'h8000_0000 : intended;
      if ((observed[i] & ~allowed) != '0) begin
        why = $sformatf("word %0d of the block is %08h, the burn blows only %08h", i, observed[i],
                        allowed);
        return 1'b0;
      end
      if (partial && observed[i] != '0) begin
        why = $sformatf("word %0d is %08h behind a word that was not finished", i, observed[i]);
        return 1'b0;
      end
      if ((i == base ? observed[i] & 32'h7FFF_FFFF : observed[i]) != intended) partial = 1'b1;
    end
    if (partial && observed[base][31]) begin
      why = $sformatf("done bit of word %0d blown on a block that was not finished", base);
      return 1'b0;
    end
    array = observed;
    return 1'b1;
  endfunction

  // sessions still open when a command has run were waiting for their grant
  function void restart_waiting();
    if (model == null) return;
    foreach (model.worlds[w]) begin
      foreach (model.worlds[w].mem[k]) model.worlds[w].mem[k].restart_session(model.ctx.mem);
    end
  endfunction

  // repair register as driven on mem_repair
  function enf_repair_reg_t repair_reg(input int unsigned node, input int unsigned memory);
    enf_mem_node state = this.state(node);
    return state == null ? '0 : state.repair[memory];
  endfunction

  function bit slot_doubtful(input int unsigned node, input int unsigned memory);
    enf_mem_node state = this.state(node);
    return state != null && state.unsure[memory] != '0;
  endfunction

  // node register REPAIR words in the repair word pair format
  function logic [WordWidth-1:0] rows_word(input int unsigned node, input int unsigned memory);
    enf_mem_node state = this.state(node);
    if (state == null) return '0;
    return state.slot_pair(state.repair[memory], state.fused[memory], 1'b0, 1'b0);
  endfunction

  function logic [WordWidth-1:0] columns_word(input int unsigned node, input int unsigned memory);
    enf_mem_node state = this.state(node);
    if (state == null) return '0;
    return state.slot_pair(state.repair[memory], state.fused[memory], 1'b1, state.flags()[memory]);
  endfunction

  // result store entry in the repair word pair format, as pages 12 to 15 show it
  function logic [WordWidth-1:0] store_word(input int unsigned node, input int unsigned memory,
                                            input bit columns);
    enf_mem_node state = this.state(node);
    if (state == null || !mem_enable_bira) return '0;
    return state.slot_pair(state.store[memory].slots, '0, columns,
                           columns ? state.flags()[memory] : state.store[memory].repairable);
  endfunction
endclass

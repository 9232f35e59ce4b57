package node_model_pkg;
  import enf_pkg::*;
  import enf_node_pkg::NodeIrqBits;
  import enf_dv_cfg_pkg::cfg_legal;

  localparam int unsigned ReportLimit = 25;
  // signed, because the settle times are compared with edges that start at -1000
  localparam int SettleCycles = 32;
  localparam int unsigned PowerWindow = 8;
  localparam int unsigned CommandWindow = 4;
  localparam int unsigned IrqSettle = 4;
  localparam int unsigned CaptureMargin = 4;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef enum int {
    ACCEPT_NO,
    ACCEPT_YES,
    ACCEPT_UNKNOWN
  } accept_e;

  typedef logic [WordWidth-1:0] word_queue_t[$];

  // command errors of one cycle set the last code in this order, the last one winning
  typedef enum int {
    ERROR_STOP,
    ERROR_PACKET,
    ERROR_ACTION
  } error_kind_e;

  typedef struct {
    longint record;
    longint request;
    logic [3:0] code;
  } action_error_t;

  int unsigned report_limit = ReportLimit;

  // scenario tally, checked at the end so that no scenario is skipped silently
  int unsigned errors;
  int unsigned unspecified_hits;
  int unsigned cfg_commits;
  int unsigned cfg_refusals;
  int unsigned stage_commits;
  int unsigned commits_at_header;
  int unsigned commits_lost_to_trailer;
  int unsigned commits_under_trailer;
  int unsigned status_fills;
  int unsigned page_fills[PageWords];
  int unsigned unavailable_fills;
  int unsigned return_words;
  int unsigned patterns_committed;
  int unsigned patterns_failed;
  int unsigned patterns_observed;
  int unsigned fail_entries;
  int unsigned captures;
  int unsigned lost_clears;
  int unsigned power_drops;
  int unsigned mbist_accepts;
  int unsigned mbist_refusals;
  int unsigned mbist_stops;
  int unsigned actions_accepted;
  int unsigned actions_refused;
  int unsigned refusals_deferred;
  int unsigned masked_words;
  int unsigned ignored_packets;
  int unsigned held_shifts;
  int unsigned overruns;

  function automatic void fail(input string text);
    errors++;
    if (errors <= report_limit) $display("ERROR %0t %s", $time, text);
  endfunction

  // MBIST setup legality, lowest refusal code first among the field checks
  function automatic bit mbist_legal(input logic [WordWidth-1:0] words[10]);
    logic [WordWidth-1:0] setup = words[1];
    int unsigned elements;
    if (setup[2:0] < 1 || setup[2:0] > LaneCount) return 1'b0;
    if (setup[7:4] == '0 || setup[3] || setup[31:16] != '0) return 1'b0;
    if (setup[11:9] > 3'd2) return 1'b0;
    if (setup[11:9] != 3'd0) return 1'b1;
    elements = setup[15:12];
    if (elements < 1 || elements > MarchElements) return 1'b0;
    for (int unsigned element = 0; element < elements; element++) begin
      if (words[2+element][1:0] == 2'd3 || words[2+element][31:16] != '0) return 1'b0;
      for (int unsigned op = 0; op <= words[2+element][3:2]; op++) begin
        if (words[2+element][4+3*op+:3] > 3'd3) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [63:0] chain_mask_of(input int unsigned count);
    logic [63:0] mask = '0;
    for (int unsigned chain = 0; chain < 64; chain++) mask[chain] = chain < count;
    return mask;
  endfunction

  // the physical chains of one partition, followed shift by shift
  class chain_model;
    int unsigned length;
    logic [31:0] value[64];
    logic [31:0] known[64];

    function new(input int unsigned length);
      this.length = length;
      foreach (value[i]) begin
        value[i] = '0;
        known[i] = '0;
      end
    endfunction

    function void unload(output logic [63:0] bits, output logic [63:0] bits_known);
      foreach (value[i]) begin
        bits[i] = value[i][length-1];
        bits_known[i] = known[i][length-1];
      end
    endfunction

    function void shift(input logic [63:0] bits);
      foreach (value[i]) begin
        value[i] = {value[i][30:0], bits[i]};
        known[i] = {known[i][30:0], 1'b1};
      end
    endfunction

    function void capture(input int unsigned pulses);
      foreach (value[i]) if (pulses % 2 == 1) value[i] = ~value[i];
    endfunction

    function void forget();
      foreach (known[i]) known[i] = '0;
    endfunction
  endclass

  typedef struct {
    bit write;
    int unsigned address;
    logic [MemDataWidth-1:0] data;
    int unsigned element;
    int unsigned background;
  } memory_op_t;

  // one selected memory of a session and its place in the lane plan
  class memory_run;
    int unsigned memory;
    memory_op_t ops[$];
    longint start;
    longint done;
    enf_dv_pkg::enf_mem_test test;
    bit ran;
  endclass

  // MBIST sessions of a node with memories, from the session timing of the specification
  class memory_session;
    int unsigned slot;
    int unsigned id;
    enf_dv_pkg::enf_mem_context memories_shared;

    // always-on part
    logic [MemPerNode-1:0] unrepairable;
    logic [MemPerNode-1:0] unrepairable_unsure;

    // partition
    enf_store_entry_t store[MemPerNode];
    logic [MemPerNode-1:0] tested;
    logic [MemPerNode-1:0] failed;
    bit mbist_fail;
    enf_mem_log_entry_t log_entries[$];
    int unsigned log_overflow;
    int unsigned lanes_requested;
    int unsigned lanes_granted;
    bit lanes_unsure;

    // session in progress, and one that a power-off has cut in the cycle before its reset
    bit open;
    bit cut;
    longint trailer;
    longint grant_cycle;
    longint stop_cycle;
    longint last_done;
    longint end_cycle;
    longint end_seen;
    longint quiet_from;
    int unsigned requested;
    logic [WordWidth-1:0] setup;
    logic [WordWidth-1:0] elements[8];
    memory_run runs[$];

    // checks and tally
    longint checked_cycles;
    longint checked_operations;
    longint checked_fields;
    int unsigned sessions;
    int unsigned completed;
    int unsigned disabled;
    int unsigned powered_off;
    int unsigned failed_memories;
    int unsigned unrepairable_memories;
    int unsigned repaired_memories;

    function new(input int unsigned slot, input int unsigned id,
                 input enf_dv_pkg::enf_mem_context memories_shared);
      this.slot = slot;
      this.id = id;
      this.memories_shared = memories_shared;
      sessions = 0;
      completed = 0;
      disabled = 0;
      powered_off = 0;
      failed_memories = 0;
      unrepairable_memories = 0;
      repaired_memories = 0;
      checked_cycles = 0;
      checked_operations = 0;
      checked_fields = 0;
      reset();
    endfunction

    function void reset();
      unrepairable = '0;
      unrepairable_unsure = '0;
      reset_partition();
    endfunction

    function void reset_partition();
      foreach (store[m]) store[m] = '0;
      tested = '0;
      failed = '0;
      mbist_fail = 1'b0;
      log_entries.delete();
      log_overflow = 0;
      lanes_requested = 0;
      lanes_granted = 0;
      lanes_unsure = 1'b0;
      open = 1'b0;
      cut = 1'b0;
      trailer = -1000;
      grant_cycle = Never;
      stop_cycle = Never;
      last_done = Never;
      end_cycle = -1000;
      end_seen = -1000;
      quiet_from = -1000;
      runs.delete();
      content_lost();
    endfunction

    // The testbench clears the memories when the partition or the core is reset, because the
    // operations of a session cut short by a power-off are given only to the cycle.
    bit content_cleared;

    function void content_lost();
      content_cleared = 1'b1;
      for (int unsigned m = 0; m < MemPerNode; m++) begin
        enf_dv_pkg::enf_sram_array array = memories_shared.array(slot, m);
        foreach (array.lines[i]) array.lines[i] = '0;
      end
    endfunction

    function bit present(input int unsigned memory);
      return memories_shared.array(slot, memory).valid;
    endfunction

    function logic [MemPerNode-1:0] tested_set(input logic [WordWidth-1:0] select);
      logic [MemPerNode-1:0] list = '0;
      for (int unsigned m = 0; m < MemPerNode; m++) list[m] = select[m] && present(m);
      return list;
    endfunction

    // operations of one memory in March order
    function void build_ops(input memory_run run);
      enf_dv_pkg::enf_sram_array array = memories_shared.array(slot, run.memory);
      enf_dv_pkg::enf_march_element_t march[$];
      logic [MemDataWidth-1:0] mask;
      bit fast_row = !setup[8];
      enf_dv_pkg::march_elements(setup, elements, march);
      mask = array.width >= MemDataWidth ? '1 : (MemDataWidth'(1) << array.width) - 1;
      run.ops.delete();
      for (int unsigned background = 0; background < BackgroundCount; background++) begin
        if (!setup[4+background]) continue;
        foreach (march[e]) begin
          for (int unsigned position = 0; position < array.words; position++) begin
            int unsigned address;
            logic [MemDataWidth-1:0] pattern;
            address = memories_shared.address_at(
                array, march[e].direction == DIR_DOWN ? array.words - 1 - position : position,
                fast_row);
            pattern = memories_shared.background_word(array, address, background);
            foreach (march[e].ops[o]) begin
              memory_op_t op;
              op.write = march[e].ops[o] == MARCH_W0 || march[e].ops[o] == MARCH_W1;
              op.address = address;
              op.data = march[e].ops[o] == MARCH_W1 || march[e].ops[o] == MARCH_R1 ?
                  ~pattern & mask : pattern;
              op.element = e;
              op.background = background;
              run.ops.push_back(op);
            end
          end
        end
      end
    endfunction

    // accepted MBIST packet whose trailer is delivered in cycle a, with memories to test
    function void accept(input longint a, input logic [WordWidth-1:0] words[10]);
      logic [MemPerNode-1:0] list = tested_set(words[0]);
      open = 1'b1;
      trailer = a;
      grant_cycle = Never;
      stop_cycle = Never;
      last_done = Never;
      end_cycle = Never;
      setup = words[1];
      foreach (elements[i]) elements[i] = words[2+i];
      runs.delete();
      for (int unsigned m = 0; m < MemPerNode; m++) begin
        memory_run run;
        if (!list[m]) continue;
        run = new();
        run.memory = m;
        run.ran = 1'b0;
        build_ops(run);
        runs.push_back(run);
      end
      requested = setup[2:0] < runs.size() ? setup[2:0] : runs.size();
      lanes_requested = 0;
      lanes_granted = 0;
      lanes_unsure = 1'b0;
      sessions++;
    endfunction

    // lane plan from the first cycle with the grant
    function void take_grant(input longint g, input int unsigned lanes);
      longint free_at[LaneCount];
      grant_cycle = g;
      lanes_granted = lanes;
      foreach (free_at[l]) free_at[l] = g + 2;
      last_done = 0;
      foreach (runs[i]) begin
        int unsigned best = 0;
        for (int unsigned l = 1; l < lanes; l++) if (free_at[l] < free_at[best]) best = l;
        runs[i].start = free_at[best];
        runs[i].done = runs[i].start + 8 + runs[i].ops.size();
        free_at[best] = runs[i].done + 1;
        if (runs[i].done > last_done) last_done = runs[i].done;
      end
      if (stop_cycle == Never) end_cycle = last_done + (mem_enable_bira() ? 7 : 4);
      else lanes_unsure = 1'b1;
    endfunction

    static function bit mem_enable_bira();
      return enf_dv_pkg::mem_enable_bira;
    endfunction

    function bit testing(input longint c);
      return open && !cut && c > trailer && (last_done == Never || c <= last_done) &&
          stop_cycle == Never;
    endfunction

    // the engine first sees a disable in cycle t
    function void stop(input longint t);
      longint x = -1;
      stop_cycle = t;
      if (grant_cycle != Never && grant_cycle > t) begin
        grant_cycle = Never;
        lanes_granted = 0;
        lanes_unsure = 1'b1;
      end
      if (grant_cycle != Never) begin
        foreach (runs[i]) if (runs[i].done <= t && runs[i].done > x) x = runs[i].done;
      end
      if (t < trailer + 2 || grant_cycle == Never || grant_cycle + 2 > t) lanes_unsure = 1'b1;
      end_cycle = x >= 0 && x + 7 > t + 3 ? x + 7 : t + 3;
      disabled++;
    endfunction

    function longint cutoff();
      return stop_cycle == Never ? Never : stop_cycle;
    endfunction

    // a memory's operations up to a cycle, on the model's copy of the memory, with the records
    // that the collar sends by then
    function void run_memory(input memory_run run, input longint limit,
                             output bit complete);
      enf_dv_pkg::enf_sram_array array = memories_shared.array(slot, run.memory);
      enf_repair_reg_t repair = repair_of(run.memory);
      logic [MemDataWidth-1:0] mask;
      run.test = new();
      run.test.memory = run.memory;
      run.test.length = run.ops.size();
      mask = array.width >= MemDataWidth ? '1 : (MemDataWidth'(1) << array.width) - 1;
      complete = run.done <= limit;
      foreach (run.ops[k]) begin
        if (run.start + 3 + k > limit) break;
        if (run.ops[k].write) begin
          array.write(run.ops[k].address, run.ops[k].data, repair);
        end else begin
          logic [MemDataWidth-1:0] diff;
          diff = (array.read(run.ops[k].address, repair) ^ run.ops[k].data) & mask;
          if (diff != '0 && run.start + 8 + k <= limit) begin
            run.test.records.push_back(memories_shared.record(array, run.memory, run.ops[k].address, diff,
                                                      run.ops[k].element,
                                                      run.ops[k].background));
            run.test.record_ops.push_back(k);
          end
        end
      end
      run.ran = 1'b1;
      if (complete) memories_shared.analyze(int'(id), run.test, repair, store[run.memory].slots);
    endfunction

    // set by the node model, so that a test runs with the repair in force
    enf_repair_reg_t repairs[MemPerNode];

    function enf_repair_reg_t repair_of(input int unsigned memory);
      return repairs[memory];
    endfunction

    // results once the session has ended; records of one cycle enter the log in lane order
    function void finish();
      longint limit = cutoff();
      bit complete[$];
      int next[$];
      if (grant_cycle != Never) begin
        foreach (runs[i]) begin
          bit whole;
          run_memory(runs[i], limit, whole);
          complete.push_back(whole);
          next.push_back(0);
        end
        forever begin
          int chosen = -1;
          longint chosen_cycle = 0;
          int unsigned chosen_lane = 0;
          foreach (runs[i]) begin
            longint cycle;
            if (next[i] >= runs[i].test.records.size()) continue;
            cycle = runs[i].start + 8 + runs[i].test.record_ops[next[i]];
            if (chosen < 0 || cycle < chosen_cycle ||
                (cycle == chosen_cycle && lane_of(i) < chosen_lane)) begin
              chosen = i;
              chosen_cycle = cycle;
              chosen_lane = lane_of(i);
            end
          end
          if (chosen < 0) break;
          if (log_entries.size() < MemLogDepth) begin
            log_entries.push_back(runs[chosen].test.records[next[chosen]]);
          end else if (log_overflow < 255) begin
            log_overflow++;
          end
          next[chosen]++;
        end
        foreach (runs[i]) begin
          int unsigned m = runs[i].memory;
          if (!complete[i]) continue;
          tested[m] = 1'b1;
          if (runs[i].test.records.size() != 0) begin
            failed[m] = 1'b1;
            mbist_fail = 1'b1;
            failed_memories++;
          end
          if (!mem_enable_bira()) continue;
          if (!runs[i].test.result.repairable) begin
            unrepairable[m] = 1'b1;
            store[m].repairable = 1'b0;
            unrepairable_memories++;
          end else begin
            store[m].slots = enf_dv_pkg::enf_mem_node::add_slots(store[m].slots,
                                                                 runs[i].test.result.slots);
            store[m].repairable = runs[i].test.records.size() != 0;
            if (runs[i].test.records.size() != 0) repaired_memories++;
          end
        end
      end
      if (stop_cycle == Never) completed++;
      open = 1'b0;
      end_seen = end_cycle;
    endfunction

    // lane of a run in the plan, from its start and the runs before it
    function int unsigned lane_of(input int i);
      longint free_at[LaneCount];
      foreach (free_at[l]) free_at[l] = grant_cycle + 2;
      for (int j = 0; j <= i; j++) begin
        int unsigned best = 0;
        for (int unsigned l = 1; l < lanes_granted; l++) if (free_at[l] < free_at[best]) best = l;
        if (j == i) return best;
        free_at[best] = runs[j].done + 1;
      end
      return 0;
    endfunction

    // A power-off whose first sampling edge is e puts the partition in reset from cycle e+1.
    // Results delivered by cycle e have set their unrepairable flags in the always-on part.
    function void power_cut(input longint e);
      if (!open || cut) return;
      if (grant_cycle != Never) begin
        foreach (runs[i]) begin
          bit whole;
          if (runs[i].done > e) continue;
          run_memory(runs[i], e, whole);
          if (!mem_enable_bira() || runs[i].test.result.repairable) continue;
          if (runs[i].done + 5 < e - 1) unrepairable[runs[i].memory] = 1'b1;
          else if (runs[i].done + 5 <= e + 1) unrepairable_unsure[runs[i].memory] = 1'b1;
        end
      end
      powered_off++;
      cut = 1'b1;
    endfunction

    // expected request and operations of cycle c, and the grant that the node holds in it
    function void check_cycle(input longint c, input logic [2:0] grant, input logic [2:0] request,
                              input enf_mem_req_t requests[MemPerNode]);
      int unsigned expected_request = 0;
      longint request_end;
      checked_cycles++;
      if (open && !cut) begin
        request_end = stop_cycle != Never ? stop_cycle + 1 : last_done != Never ? last_done + 2 :
            Never;
        if (c >= trailer + 2 && c < request_end) begin
          expected_request = requested;
          lanes_requested  = requested;
        end
        if (grant_cycle == Never && grant != '0 && c >= trailer + 3 && c <= stop_cycle &&
            c < request_end) begin
          take_grant(c, grant);
        end
      end
      if (request !== 3'(expected_request)) begin
        fail($sformatf("cycle %0d node %0d: request %0d, expected %0d", c, id, request,
                       expected_request));
      end

      for (int unsigned m = 0; m < MemPerNode; m++) begin
        memory_op_t op;
        bit active = 1'b0;
        if (open && !cut && grant_cycle != Never && c <= stop_cycle) begin
          foreach (runs[i]) begin
            if (runs[i].memory != m) continue;
            if (c >= runs[i].start + 3 && c < runs[i].start + 3 + runs[i].ops.size()) begin
              active = 1'b1;
              op = runs[i].ops[c-runs[i].start-3];
            end
          end
        end
        if (!active) begin
          if (requests[m].rd_en !== 1'b0 || requests[m].wr_en !== 1'b0) begin
            fail($sformatf("cycle %0d node %0d memory %0d: operation where none is expected", c,
                           id, m));
          end
          continue;
        end
        checked_operations++;
        if (op.write) begin
          if (requests[m].wr_en !== 1'b1 || requests[m].rd_en !== 1'b0 ||
              requests[m].wr_addr !== MemAddrWidth'(op.address) ||
              requests[m].wr_data !== op.data) begin
            fail($sformatf("cycle %0d node %0d memory %0d: %p, expected write %0d data %h", c, id,
                           m, requests[m], op.address, op.data));
          end
        end else if (requests[m].rd_en !== 1'b1 || requests[m].wr_en !== 1'b0 ||
                     requests[m].rd_addr !== MemAddrWidth'(op.address)) begin
          fail($sformatf("cycle %0d node %0d memory %0d: %p, expected read %0d", c, id, m,
                         requests[m], op.address));
        end
      end
    endfunction

    // the session has ended by this cycle; results are applied once
    function bit ended(input longint c);
      return open && !cut && end_cycle != Never && c >= end_cycle;
    endfunction

    // Session fields are compared from the word that the node latches at the edge after the end
    // of the session, and away from the actions that change them.
    function bit settled(input longint now);
      if (open || now <= end_seen || now <= quiet_from + 4) return 1'b0;
      checked_fields++;
      return 1'b1;
    endfunction

    function logic [WordWidth-1:0] pending_mask();
      logic [WordWidth-1:0] mask = '0;
      foreach (store[m]) begin
        mask[m] = store[m].slots.row0_enable | store[m].slots.row1_enable |
            store[m].slots.column0_enable | store[m].slots.column1_enable;
      end
      return mask;
    endfunction

    function logic [WordWidth-1:0] repairable_mask();
      logic [WordWidth-1:0] mask = '0;
      foreach (store[m]) mask[m] = store[m].repairable;
      return mask;
    endfunction

    function logic [WordWidth-1:0] store_word(input int unsigned memory, input bit columns);
      logic [WordWidth-1:0] word = '0;
      enf_repair_reg_t slots = store[memory].slots;
      if (columns) begin
        word[7:0] = slots.column0;
        word[9] = slots.column0_enable;
        word[23:16] = slots.column1;
        word[25] = slots.column1_enable;
        word[31] = unrepairable[memory];
      end else begin
        word[8:0] = slots.row0;
        word[9] = slots.row0_enable;
        word[24:16] = slots.row1;
        word[25] = slots.row1_enable;
        word[31] = store[memory].repairable;
      end
      return word;
    endfunction

    function logic [WordWidth-1:0] log_word(input int unsigned entry, input bit second);
      logic [WordWidth-1:0] word = '0;
      enf_mem_log_entry_t record;
      if (entry >= log_entries.size()) return word;
      record = log_entries[entry];
      if (second) begin
        word[7:0] = record.column0;
        word[15:8] = record.column1_valid ? record.column1 : '0;
        word[27:16] = 12'(record.address);
      end else begin
        word[8:0] = record.row;
        word[13:9] = record.memory;
        word[14] = record.column0_valid;
        word[15] = record.column1_valid;
        word[16] = record.multi;
        word[19:17] = 3'(record.element);
        word[21:20] = record.background;
        word[31] = 1'b1;
      end
      return word;
    endfunction

    // node register STORE_REMOVE
    function void store_remove(input int unsigned memory, input logic [3:0] mask);
      if (mask[0]) {store[memory].slots.row0_enable, store[memory].slots.row0} = '0;
      if (mask[1]) {store[memory].slots.row1_enable, store[memory].slots.row1} = '0;
      if (mask[2]) {store[memory].slots.column0_enable, store[memory].slots.column0} = '0;
      if (mask[3]) {store[memory].slots.column1_enable, store[memory].slots.column1} = '0;
    endfunction

  endclass

  // reference node: router, partition and always-on part, stepped once per rising edge
  class node_model;
    int unsigned id;
    chain_model chains;

    // router
    bit [5:0] power_history;
    bit [1:0] enable_history;
    longint power_change_edge;
    longint enable_change_edge;
    bit partition_off;
    accept_e accept;
    bit match;
    bit in_packet;
    enf_header_t header;
    int unsigned index;
    int unsigned page;
    bit clear_lost;

    // always-on part
    bit results_lost;
    logic [NodeIrqBits-1:0] irq_status;
    logic [NodeIrqBits-1:0] irq_enable;
    logic [NodeIrqBits-1:0] irq_known;
    longint irq_settle[NodeIrqBits];
    longint irq_enable_edge;
    logic [RowWidth-1:0] slot_address[MemPerNode][RepairSlots];
    bit slot_enable[MemPerNode][RepairSlots];
    bit slot_fused[MemPerNode][RepairSlots];
    longint repair_change_edge;
    longint repair_check_edge;

    // configuration
    logic [WordWidth-1:0] cfg_words[3];
    logic [WordWidth-1:0] cfg_stage[3];
    logic [WordWidth-1:0] shadow[3];
    bit [2:0] seen;
    bit config_valid;
    bit config_error;
    longint cfg_packet_edge;
    longint cfg_stage_edge;
    bit stage_error_before;

    // configuration and interrupt bit 4 from before the last staged commit
    logic [WordWidth-1:0] cfg_before[3];
    bit valid_before;
    bit irq_status_before;
    bit irq_known_before;
    longint irq_settle_before;
    bit ring_fill;

    // configuration in force for the packet at the node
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

    // held pattern and results
    logic [PatternIdWidth-1:0] held_index;
    bit held_valid;
    bit loaded;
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
    bit stream_error;
    bit results_unsure;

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
    bit failed_known;
    logic [PatternIdWidth-1:0] failed_load;
    logic [PatternIdWidth-1:0] failed_unload;
    bit failed_load_valid;
    bit failed_unload_valid;

    // scan packet at the node
    bit scan_open;
    logic [3:0] scan_opcode;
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
    logic [63:0] stim_vector;
    logic [63:0] expect_vector;
    logic [63:0] mask_vector;
    longint stream_settle;
    longint capture_end;
    longint capture_done;
    int capture_settle;

    // shift held through a capture window, and a packet that overran it
    bit shift_held;
    longint held_pulse;
    int held_settle;
    longint last_pulse;
    bit capture_overrun;
    bit overrun_open;
    int overrun_index;

    // scan packet ignored in an MBIST session
    bit ignored_open;
    logic [3:0] ignored_opcode;
    bit ignored_prefix_seen;
    bit ignored_irq;

    // memory test and actions
    logic [WordWidth-1:0] command_words[10];
    bit mbist_done;
    logic [WordWidth-1:0] mbist_select;
    logic [WordWidth-1:0] mbist_setup;
    logic [3:0] last_error;
    int error_count;
    longint command_edge;
    longint action_edge;
    logic [3:0] action_code;
    bit action_unsure;
    longint session_edge;
    longint stop_edge;
    longint mbist_trailer_edge;
    longint repair_trailer_edge;
    longint error_edge;
    error_kind_e error_kind;
    action_error_t action_errors[$];

    // set for a node whose memory tests the testbench checks itself
    bit mbist_unmodeled;

    // sessions with memories, on nodes that have them
    memory_session memories;

    bit trace;

    function void note(input string text);
      if (trace) $display("model node %0d: %s", id, text);
    endfunction

    function new(input int unsigned node_id, input int unsigned chain_length);
      id = node_id;
      chains = new(chain_length);
      mbist_unmodeled = 1'b0;
      memories = null;
      next_tag = 1;
      reset();
    endfunction

    // core reset
    function void reset();
      power_history = '0;
      enable_history = '0;
      power_change_edge = 0;
      enable_change_edge = 0;
      partition_off = 1'b1;
      accept = ACCEPT_NO;
      match = 1'b0;
      in_packet = 1'b0;
      header = '0;
      index = 0;
      page = 0;
      clear_lost = 1'b0;
      results_lost = 1'b0;
      irq_status = '0;
      irq_enable = '0;
      irq_known = '1;
      foreach (irq_settle[i]) irq_settle[i] = 0;
      irq_enable_edge = 0;
      foreach (slot_address[m, s]) begin
        slot_address[m][s] = '0;
        slot_enable[m][s]  = 1'b0;
        slot_fused[m][s]   = 1'b0;
      end
      repair_change_edge = 0;
      repair_check_edge  = 0;
      if (memories != null) memories.reset();
      reset_partition();
    endfunction

    function void reset_partition();
      cfg_words = '{default: '0};
      cfg_stage = '{default: '0};
      shadow = '{default: '0};
      seen = '0;
      config_valid = 1'b0;
      config_error = 1'b0;
      cfg_packet_edge = -100;
      cfg_stage_edge = -100;
      stage_error_before = 1'b0;
      cfg_before = '{default: '0};
      valid_before = 1'b0;
      ring_fill = 1'b0;
      mode = 0;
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
      stream_error = 1'b0;
      results_unsure = 1'b0;
      active = 1'b0;
      pending_sticky = '0;
      return_value.delete();
      return_known.delete();
      failed_known = 1'b0;
      scan_open = 1'b0;
      segment_seen = 1'b0;
      ignored_open = 1'b0;
      ignored_prefix_seen = 1'b0;
      ignored_irq = 1'b0;
      stream_settle = -1000;
      capture_end = -1000;
      capture_done = -1000;
      capture_settle = 0;
      shift_held = 1'b0;
      held_pulse = -1000;
      held_settle = 0;
      last_pulse = -1000;
      capture_overrun = 1'b0;
      overrun_open = 1'b0;
      overrun_index = 0;
      command_words = '{default: '0};
      mbist_done = 1'b0;
      mbist_select = '0;
      mbist_setup = '0;
      last_error = '0;
      error_count = 0;
      command_edge = -1000;
      action_edge = -1000;
      action_code = '0;
      action_unsure = 1'b0;
      session_edge = -1000;
      stop_edge = -1000;
      mbist_trailer_edge = -1000;
      repair_trailer_edge = -1000;
      error_edge = -1000;
      error_kind = ERROR_STOP;
      action_errors.delete();
      chains.forget();
      if (memories != null) memories.reset_partition();
    endfunction

    // interrupt events, each bit settles some cycles after the model sets it
    function void irq_event(input int unsigned bit_index, input longint now,
                            input int unsigned delay);
      if (trace) note($sformatf("interrupt bit %0d at %0d", bit_index, now));
      irq_status[bit_index] = 1'b1;
      irq_known[bit_index]  = 1'b1;
      if (irq_settle[bit_index] < now + delay) irq_settle[bit_index] = now + delay;
    endfunction

    // an event of the partition that has not settled may or may not reach the always-on register
    function void drop_partition_events(input longint now);
      for (int unsigned b = 0; b < NodeIrqBits; b++) begin
        if (b == 8 || now >= irq_settle[b]) continue;
        irq_known[b]  = 1'b0;
        irq_settle[b] = now;
      end
    endfunction

    function void set_results_lost(input longint now);
      if (!results_lost) irq_event(8, now, IrqSettle);
      results_lost = 1'b1;
    endfunction

    function void set_stream_error(input longint now);
      if (!stream_error) irq_event(5, now, SettleCycles + 2);
      stream_error = 1'b1;
    endfunction

    function void record_error(input error_kind_e kind, input int unsigned code,
                               input longint now);
      if (trace) note($sformatf("command error %0d (%s) at %0d", code, kind.name(), now));
      if (now != error_edge || kind >= error_kind) begin
        last_error = 4'(code);
        error_kind = kind;
      end
      error_edge = now;
      if (error_count < 255) error_count++;
      irq_event(7, now, IrqSettle);
      command_edge = now;
    endfunction

    // an action refused at edge t is recorded at edge t+1. a REPAIR trailer and an APB write
    // refused at the same edge are recorded one edge apart, the packet's first.
    function void refuse_action(input int unsigned code, input longint now);
      action_error_t refusal;
      refusal.record = now + 1;
      refusal.request = now;
      refusal.code = 4'(code);
      foreach (action_errors[i]) begin
        if (action_errors[i].request == now && action_errors[i].record >= refusal.record) begin
          refusal.record = action_errors[i].record + 1;
          refusals_deferred++;
        end
      end
      action_errors.push_back(refusal);
    endfunction

    function void record_action_errors(input longint now);
      while (action_errors.size() != 0 && action_errors[0].record <= now) begin
        record_error(ERROR_ACTION, action_errors[0].code, now);
        void'(action_errors.pop_front());
      end
    endfunction

    // availability seen by the router for the word latched now
    function bit power_applied();
      return power_history[2];
    endfunction

    // a partition access at this edge while the partition reset may or may not have released
    function bit partition_unsure(input longint now);
      return power_history[2] && !(&power_history[5:2]);
    endfunction

    function bit power_unsure(input longint now);
      return now < power_change_edge + PowerWindow;
    endfunction

    // the effects of a STREAM packet may show at any time from its header to its settle time
    function bit settling(input longint now);
      return now < stream_settle || ignored_open || (scan_open && scan_opcode == OP_STREAM);
    endfunction

    // with no memory to test, the session of an MBIST trailer latched at edge t is still in
    // progress when the next word is delivered, so a header latched at edge t+1 is ignored
    // a session that a disable stops in its counting cycle holds for two more cycles
    // a register write handled at the edge at which a session ends acted in the cycle before,
    // while the session was still in progress
    function bit in_session(input longint now);
      if (memories != null && memories.open) return now > memories.trailer + 1;
      if (memories != null && memories.end_seen == now) return 1'b1;
      if (stop_edge == session_edge + 1) return now > session_edge && now <= session_edge + 3;
      return now == session_edge + 1;
    endfunction

    function bit groups_match(input int unsigned group);
      return cfg_words[2][16+group];
    endfunction

    function bit destination(input enf_header_t word);
      case (word.dest_mode)
        DEST_UNICAST: return int'(word.dest) == id;
        DEST_GROUP: return groups_match(word.dest[3:0]);
        DEST_BROADCAST: return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    function bit decided(input string what);
      if (accept == ACCEPT_UNKNOWN) begin
        unspecified_hits++;
        fail($sformatf("node %0d: %s inside the power-on window", id, what));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // status words
    function bit repair_pending();
      foreach (slot_enable[m, s]) if (slot_enable[m][s] && !slot_fused[m][s]) return 1'b1;
      return 1'b0;
    endfunction

    function logic [WordWidth-1:0] unavailable_word();
      return {UnavailableMarker, 16'd0, results_lost, 1'b0, 6'(id)};
    endfunction

    function logic [WordWidth-1:0] node_word(input longint now, output logic [WordWidth-1:0] care);
      enf_node_status_t status;
      enf_node_status_t free;
      status = '0;
      free = '0;
      status.marker = StatusMarker;
      status.node_id = 6'(id);
      status.available = 1'b1;
      status.results_lost = results_lost;
      status.config_valid = config_valid;
      status.config_error = config_error;
      status.scan_fail = sticky != '0;
      status.invalid_pattern = invalid_count != 0;
      status.unobserved_pattern = unobserved_count != 0;
      status.fail_log_overflow = overflow != 0;
      status.mbist_done = mbist_done;
      status.repair_pending = repair_pending();
      status.stream_error = stream_error;
      status.capture_overrun = capture_overrun;
      if (mbist_unmodeled) begin
        free.mbist_busy = 1'b1;
        free.mbist_done = 1'b1;
        free.mbist_fail = 1'b1;
      end
      if (settling(now) || active) free.results_pending = 1'b1;
      if (settling(now)) begin
        free.capture_overrun = 1'b1;
        free.scan_fail = 1'b1;
        free.invalid_pattern = 1'b1;
        free.unobserved_pattern = 1'b1;
        free.fail_log_overflow = 1'b1;
        free.stream_error = 1'b1;
      end
      if (results_unsure) begin
        free.capture_overrun = 1'b1;
        free.scan_fail = 1'b1;
        free.fail_log_overflow = 1'b1;
      end
      if (now < command_edge + CommandWindow) begin
        free.mbist_busy = 1'b1;
        free.mbist_done = 1'b1;
      end
      if (now < repair_change_edge + IrqSettle) free.repair_pending = 1'b1;
      if (memories != null) memory_status(now, status, free);
      // a STATUS word in the hop register in the cycle after the commit write still shows the
      // configuration before it, while a register read of that cycle shows the new one
      if (now == cfg_stage_edge && ring_fill) begin
        status.config_valid = valid_before;
        status.config_error = stage_error_before;
      end
      care = ~free;
      return status;
    endfunction

    function logic [WordWidth-1:0] list_word(input logic [PatternIdWidth-1:0] list[$],
                                             input int pair);
      logic [WordWidth-1:0] word;
      word = '0;
      if (2 * pair < list.size()) word[11:0] = list[2*pair];
      if (2 * pair + 1 < list.size()) word[27:16] = list[2*pair+1];
      return word;
    endfunction

    function int shown_count();
      int count = 0;
      foreach (log_shown[i]) if (log_shown[i]) count++;
      return count;
    endfunction

    function logic [WordWidth-1:0] repair_word(input int unsigned memory, input bit columns);
      logic [WordWidth-1:0] word;
      int unsigned first;
      word = '0;
      first = columns ? 2 : 0;
      word[8:0] = columns ? {1'b0, slot_address[memory][first][7:0]} : slot_address[memory][first];
      word[9] = slot_enable[memory][first];
      word[10] = slot_fused[memory][first];
      word[24:16] = columns ? {1'b0, slot_address[memory][first+1][7:0]} :
          slot_address[memory][first+1];
      word[25] = slot_enable[memory][first+1];
      word[26] = slot_fused[memory][first+1];
      if (columns && memories != null) word[31] = memories.unrepairable[memory];
      return word;
    endfunction

    // an unrepairable flag is compared once no session can set it and its value is known
    function bit flag_settled(input int unsigned memory, input longint now);
      return memories.settled(now) && !memories.unrepairable_unsure[memory];
    endfunction

    // session fields of the status word
    function void memory_status(input longint now, inout enf_node_status_t status,
                                inout enf_node_status_t free);
      status.mbist_busy = memories.open;
      status.mbist_fail = memories.mbist_fail;
      status.unrepairable = memories.unrepairable != '0;
      if (memories.pending_mask() != '0) status.repair_pending = 1'b1;
      if (memories.log_overflow != 0) status.fail_log_overflow = 1'b1;
      if (memories.unrepairable_unsure != '0) free.unrepairable = 1'b1;
      if (memories.open) begin
        free.mbist_fail = 1'b1;
        free.unrepairable = 1'b1;
        free.fail_log_overflow = 1'b1;
        if (memories.pending_mask() == '0) free.repair_pending = 1'b1;
      end else if (!memories.settled(now)) begin
        free.mbist_fail = 1'b1;
        free.unrepairable = 1'b1;
        free.fail_log_overflow = 1'b1;
        free.repair_pending = 1'b1;
      end
    endfunction

    // one cycle of a node with memories, checked at the end of the cycle against the grant that
    // the scheduler drives in it
    function void memory_cycle(input longint c, input logic [2:0] grant, input logic [2:0] request,
                               input enf_mem_req_t requests[MemPerNode]);
      memories.check_cycle(c, grant, request, requests);
    endfunction

    // A session ends after the words that the node latches at the edge that starts its last
    // cycle, which still show it in progress, and before the register reads of that cycle, which
    // are taken at this edge. The register writes handled at this edge belong to the cycle before.
    function void memory_edge(input longint c);
      bit done_before;
      bit fail_before;
      logic [MemPerNode-1:0] flags_before;
      if (memories == null || !memories.ended(c)) return;
      fail_before = memories.mbist_fail;
      flags_before = memories.unrepairable;
      done_before = mbist_done;
      memories.finish();
      note($sformatf("session ends in cycle %0d", c));
      mbist_done = 1'b1;
      if (!done_before) irq_event(0, c, IrqSettle);
      session_irq(1, memories.mbist_fail && !fail_before, c);
      session_irq(2, (memories.unrepairable & ~flags_before) != '0, c);
    endfunction

    // Bits 1 and 2 are left open through a session. A clear while they were open leaves them
    // unknown, because the order of the clear and the event is not followed.
    function void session_irq(input int unsigned bit_index, input bit rose, input longint now);
      if (rose && irq_known[bit_index]) irq_status[bit_index] = 1'b1;
      irq_settle[bit_index] = now + IrqSettle;
    endfunction

    function logic [WordWidth-1:0] unfused_mask();
      logic [WordWidth-1:0] mask = '0;
      foreach (slot_enable[m, s]) if (slot_enable[m][s] && !slot_fused[m][s]) mask[m] = 1'b1;
      return mask;
    endfunction

    function enf_repair_reg_t repair_reg(input int unsigned memory);
      enf_repair_reg_t value;
      value.row0 = slot_address[memory][0];
      value.row0_enable = slot_enable[memory][0];
      value.row1 = slot_address[memory][1];
      value.row1_enable = slot_enable[memory][1];
      value.column0 = slot_address[memory][2][7:0];
      value.column0_enable = slot_enable[memory][2];
      value.column1 = slot_address[memory][3][7:0];
      value.column1_enable = slot_enable[memory][3];
      return value;
    endfunction

    // word 1 to 16 of a page, with the bits that are free at this time cleared in care
    function logic [WordWidth-1:0] page_word(input int unsigned page_number,
                                             input int unsigned word_number, input longint now,
                                             output logic [WordWidth-1:0] care);
      logic [WordWidth-1:0] word;
      int unsigned entry;
      word = '0;
      care = '1;
      case (page_number)
        0: begin
          case (word_number)
            1: word = node_word(now, care);
            2, 3, 4: begin
              word = now == cfg_stage_edge && ring_fill ? cfg_before[word_number-2] :
                  cfg_words[word_number-2];
            end
            5: begin
              word[11:0] = held_index;
              word[12]   = held_valid;
              if (settling(now) || now < capture_done) care = '0;
            end
            6: begin
              word[0] = enable_history[1];
              word[1] = power_applied();
            end
            default: ;
          endcase
        end
        1: begin
          case (word_number)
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
            5, 6, 7, 8: word = list_word(invalid_list, word_number - 5);
            9, 10, 11, 12: word = list_word(unobserved_list, word_number - 9);
            default: ;
          endcase
          if (settling(now) || (results_unsure && word_number <= 3)) care = '0;
        end
        2, 3: begin
          entry = (page_number - 2) * 8 + (word_number - 1) / 2;
          if (log_shown[entry]) begin
            if (word_number % 2 == 1) begin
              word[15:0] = log_entries[entry].shift;
              word[21:16] = log_entries[entry].chain;
              word[22] = log_entries[entry].invalid;
              word[23] = log_entries[entry].valid;
            end else begin
              word[11:0] = log_entries[entry].pattern;
            end
          end
          if (settling(now) || results_unsure) care = '0;
        end
        4: begin
          case (word_number)
            1: begin
              word[7] = mbist_done;
              word[12:9] = last_error;
              word[23:16] = 8'(error_count);
              if (now < command_edge + CommandWindow) care[7:6] = '0;
              if (memories != null) begin
                word[2:0] = 3'(memories.lanes_requested);
                word[5:3] = 3'(memories.lanes_granted);
                word[6] = memories.open;
                word[8] = memories.mbist_fail;
                if (memories.lanes_unsure) care[5:0] = '0;
                if (!memories.settled(now)) begin
                  care[5:0] = '0;
                  care[8]   = 1'b0;
                end
              end
            end
            2: word = mbist_select;
            3: if (memories != null) word = memories.tested;
            4: if (memories != null) word = memories.failed;
            5: begin
              if (memories != null) begin
                word[4:0]  = 5'(memories.log_entries.size());
                word[15:8] = 8'(memories.log_overflow);
              end
            end
            6: word = mbist_setup;
            default: ;
          endcase
          if (memories != null && word_number >= 3 && word_number <= 5 && !memories.settled(now))
            care = '0;
          if (mbist_unmodeled) care = '0;
        end
        5, 6: begin
          if (memories != null) begin
            word = memories.log_word((page_number - 5) * 8 + (word_number - 1) / 2,
                                     word_number % 2 == 0);
            if (!memories.settled(now)) care = '0;
          end
        end
        7: begin
          if (word_number == 4) word = unfused_mask();
          if (memories != null) begin
            case (word_number)
              1: word = memories.repairable_mask();
              2: begin
                word = memories.unrepairable;
                care = ~memories.unrepairable_unsure;
              end
              3: word = memories.pending_mask();
              default: ;
            endcase
            if (word_number <= 3 && !memories.settled(now)) care = '0;
          end
        end
        8, 9, 10, 11: begin
          word = repair_word(8 * (page_number - 8) + (word_number - 1) / 2, word_number % 2 == 0);
          if (memories != null && word_number % 2 == 0 && !flag_settled(
                  8 * (page_number - 8) + (word_number - 1) / 2, now))
            care[31] = 1'b0;
        end
        12, 13, 14, 15: begin
          if (memories != null) begin
            entry = 8 * (page_number - 12) + (word_number - 1) / 2;
            word  = memories.store_word(entry, word_number % 2 == 0);
            if (!memories.settled(now)) care = '0;
            if (word_number % 2 == 0 && !flag_settled(entry, now)) care[31] = 1'b0;
          end
        end
        default: ;
      endcase
      return word;
    endfunction

    // configuration
    function void take_config();
      mode = cfg_words[0][25:24];
      stim_offset = cfg_words[0][4:0];
      width = cfg_words[0][8:5];
      expect_offset = cfg_words[0][13:9];
      mask_offset = cfg_words[0][18:14];
      return_offset = cfg_words[0][23:19];
      chain_length = cfg_words[1][15:0];
      chain_count = cfg_words[1][22:16];
      div = cfg_words[1][29:23];
      settle = cfg_words[2][7:0];
      pulses = cfg_words[2][10:8];
      spacing = cfg_words[2][15:11];
      chain_mask = chain_mask_of(chain_count);
    endfunction

    function void commit_config(input logic [WordWidth-1:0] words[3], input longint now);
      bit legal;
      note($sformatf("configuration %h %h %h at %0d", words[0], words[1], words[2], now));
      cfg_words = words;
      legal = cfg_legal(words[0], words[1], words[2]);
      config_valid = legal && words[0][25:24] != 0;
      if (!legal && !config_error) irq_event(4, now, IrqSettle);
      config_error = !legal;
      cfg_commits++;
      if (!legal) cfg_refusals++;
    endfunction

    // pattern bookkeeping
    function void append_invalid(input logic [PatternIdWidth-1:0] pattern);
      note($sformatf("invalid %0d", pattern));
      if (invalid_list.size() < PatternListDepth) invalid_list.push_back(pattern);
      if (invalid_count < 15) invalid_count++;
    endfunction

    function void append_unobserved(input logic [PatternIdWidth-1:0] pattern);
      note($sformatf("unobserved %0d", pattern));
      if (unobserved_list.size() < PatternListDepth) unobserved_list.push_back(pattern);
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
      patterns_failed++;
    endfunction

    function void commit_pattern(input longint now);
      verdict(tag, 1'b1);
      // with chain bits unknown, the node can have fails that the model does not see
      if (sticky == '0 && (pending_sticky != '0 || (results_unsure && observed))) begin
        irq_event(3, now, SettleCycles + 2);
        if (results_unsure) irq_known[3] = 1'b0;
      end
      sticky |= pending_sticky;
      pending_sticky = '0;
      if (load_valid) begin
        held_index = load_index;
        loaded = 1'b1;
      end
      active = 1'b0;
      patterns_committed++;
    endfunction

    function logic [63:0] field_bits(input logic [WordWidth-1:0] data, input int offset,
                                     input int position);
      logic [63:0] bits;
      if (position * width >= 64) return '0;
      bits = 64'((data >> offset) & ((32'd1 << width) - 1));
      return bits << (position * width);
    endfunction

    function int return_lag();
      return (8 + div - 1) / div;
    endfunction

    function void scan_header(input enf_header_t word, input longint now);
      scan_open = 1'b0;
      ignored_open = 1'b0;
      overrun_open = 1'b0;
      if (word.opcode != OP_STREAM && word.opcode != OP_CAPTURE) return;
      if (!config_valid) return;
      if (in_session(now)) begin
        ignore_header(word.opcode, now);
        return;
      end
      take_config();
      scan_open = 1'b1;
      scan_opcode = word.opcode;
      in_sequence = 1'b0;
      segment_seen = 1'b0;
      stim_vector = '0;
      expect_vector = '0;
      mask_vector = '0;
    endfunction

    function void segment_begin(input logic [WordWidth-1:0] segment_word, input longint now);
      segment_seen = 1'b1;
      segment_repeat = 1'b0;
      segment_first = prefix[24];
      segment_last = prefix[25];
      segment_load_valid = prefix[26];
      segment_unload_valid = prefix[27];
      segment_load = prefix[11:0];
      segment_unload = prefix[23:12];
      segment_start = segment_word[15:0];
      note($sformatf(
           "prefix %h start %0d at %0d, active %0b shifts %0d, held %0d valid %0b loaded %0b",
           prefix,
           segment_start,
           now,
           active,
           shifts,
           held_index,
           held_valid,
           loaded
           ));

      if (segment_first) begin
        if (active) begin
          fail_pattern();
          set_stream_error(now);
        end
        in_sequence = segment_start == 0;
        if (!in_sequence) begin
          set_stream_error(now);
          clear_held();
          chains.forget();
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
          else patterns_observed++;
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
        set_stream_error(now);
        clear_held();
        chains.forget();
      end
    endfunction

    function void log_fails(input logic [63:0] fails, input int shift);
      for (int chain = 0; chain < 64; chain++) begin
        if (!fails[chain]) continue;
        fail_entries++;
        if (log_used < ScanLogDepth) begin
          log_entries[log_used] = '0;
          log_entries[log_used].pattern = unload_index;
          log_entries[log_used].chain = ChainIdWidth'(chain);
          log_entries[log_used].shift = ShiftWidth'(shift);
          log_tag[log_used] = tag;
          log_shown[log_used] = 1'b0;
          log_used++;
        end else if (overflow < 255) begin
          overflow++;
        end
      end
    endfunction

    function void issue_shift(input int shift, input bit compare);
      logic [63:0] unload_bits;
      logic [63:0] unload_known;
      logic [63:0] fails;
      chains.unload(unload_bits, unload_known);
      chains.shift(stim_vector & chain_mask);
      if (!compare) return;
      if (mode == SCAN_RETURN) begin
        return_value[shift] = unload_bits & chain_mask;
        return_known[shift] = unload_known | ~chain_mask;
      end
      if (mode == SCAN_COMPARE && observed) begin
        if (((~unload_known) & mask_vector & chain_mask) != '0) results_unsure = 1'b1;
        fails = (unload_bits ^ expect_vector) & mask_vector & chain_mask & unload_known;
        if (fails != '0) begin
          pending_sticky |= fails;
          log_fails(fails, shift);
        end
      end
    endfunction

    // one payload word of a delivered STREAM packet, returns the word forwarded
    function logic [WordWidth-1:0] stream_word(input int unsigned word_index,
                                               input logic [WordWidth-1:0] data, input longint now,
                                               inout logic [WordWidth-1:0] care);
      int data_index;
      int position;
      int shift;
      int source;
      logic [WordWidth-1:0] forwarded;
      forwarded = data;
      if (word_index == 0) begin
        prefix = data;
        return forwarded;
      end
      if (word_index == 1) begin
        segment_begin(data, now);
        return forwarded;
      end

      data_index = word_index - 2;
      position = data_index % div;
      shift = segment_start + data_index / div;
      source = shift - return_lag();
      if (shift_held && now >= held_pulse) shift_held = 1'b0;

      // the rest of an overrun packet passes, past two undefined return fields
      if (overrun_open) begin
        if (mode == SCAN_RETURN && word_index == overrun_index + 1) begin
          for (int b = 0; b < width; b++) care[return_offset+b] = 1'b0;
        end
        return forwarded;
      end
      if (shift_held) begin
        capture_overrun_at(word_index, now);
        if (mode == SCAN_RETURN) for (int b = 0; b < width; b++) care[return_offset+b] = 1'b0;
        return forwarded;
      end

      // with one shift of lag and a short settle, the chain outputs reach the return path late
      if (mode == SCAN_RETURN && return_lag() == 1 && held_pulse > -1000 && now >= held_pulse &&
          now <= held_pulse + 2 - 2 * held_settle) begin
        for (int b = 0; b < width; b++) care[return_offset+b] = 1'b0;
      end

      // returned data of the shift R earlier in this pattern
      if (mode == SCAN_RETURN && in_sequence) begin
        if (return_value.exists(source)) begin
          for (int b = 0; b < width; b++) begin
            int j = position * width + b;
            forwarded[return_offset+b] = j < 64 ? return_value[source][j] : 1'b0;
            care[return_offset+b] = j >= 64 || return_known[source][j];
          end
          return_words++;
        end else if (source >= chain_length) begin
          for (int b = 0; b < width; b++) care[return_offset+b] = 1'b0;
        end
      end else if (mode == SCAN_RETURN && source >= 0) begin
        for (int b = 0; b < width; b++) care[return_offset+b] = 1'b0;
      end

      stim_vector |= field_bits(data, stim_offset, position);
      if (mode == SCAN_COMPARE) begin
        expect_vector |= field_bits(data, expect_offset, position);
        mask_vector |= field_bits(data, mask_offset, position);
      end
      if (position != div - 1) return forwarded;

      if (shift < chain_length) begin
        if (now + 2 < capture_end) begin
          note($sformatf("shift %0d held until %0d at %0d", shift, capture_end, now));
          shift_held  = 1'b1;
          held_pulse  = capture_end;
          held_settle = capture_settle;
          held_shifts++;
          last_pulse = capture_end;
        end else begin
          last_pulse = now + 2;
        end
      end
      if (in_sequence && shift < chain_length) issue_shift(shift, 1'b1);
      if (in_sequence) shifts++;
      stim_vector   = '0;
      expect_vector = '0;
      mask_vector   = '0;
      return forwarded;
    endfunction

    function void capture_overrun_at(input int unsigned word_index, input longint now);
      note($sformatf("capture overrun at word %0d at %0d", word_index, now));
      overrun_open  = 1'b1;
      overrun_index = word_index;
      if (!capture_overrun) irq_event(6, now, SettleCycles + 2);
      capture_overrun = 1'b1;
      clear_held();
      stim_vector   = '0;
      expect_vector = '0;
      mask_vector   = '0;
      overruns++;
    endfunction

    function void stream_trailer(input bit good, input longint now);
      stream_settle = now + SettleCycles;
      if (last_pulse + SettleCycles - 1 > stream_settle)
        stream_settle = last_pulse + SettleCycles - 1;
      if (!segment_seen) return;
      if (!in_sequence) begin
        if (!segment_repeat) begin
          fail_indices(segment_load_valid, segment_load, segment_unload_valid, segment_unload);
          remember_failed(segment_load, segment_load_valid, segment_unload, segment_unload_valid);
        end
        return;
      end
      if (!good) begin
        fail_pattern();
        return;
      end
      if (!segment_last) return;
      if (shifts < chain_length) begin
        fail_pattern();
        set_stream_error(now);
        return;
      end
      commit_pattern(now);
    endfunction

    function void capture_trailer(input longint now);
      longint start;
      if (active) begin
        fail_pattern();
        set_stream_error(now);
      end
      start = now + 2;
      if (capture_end > start) start = capture_end;
      if (shift_held && held_pulse + 1 > start) start = held_pulse + 1;
      capture_end = start + 3 * settle + (pulses - 1) * spacing + 1;
      capture_settle = settle;
      capture_done = capture_end + CaptureMargin;
      chains.capture(pulses);
      held_valid = loaded;
      loaded = 1'b0;
      captures++;
    endfunction

    // a node in scan use reports the packet but neither shifts nor captures, so the held pattern
    // stays, and the interrupt of its stream_error is left open until the trailer. The packet
    // never becomes the pattern that failed last, so a later segment of it appends again.
    function void ignore_header(input logic [3:0] opcode, input longint now);
      note($sformatf("opcode %0d ignored in a session at %0d", opcode, now));
      ignored_open = 1'b1;
      ignored_opcode = opcode;
      ignored_prefix_seen = 1'b0;
      ignored_irq = !stream_error;
      stream_error = 1'b1;
      if (ignored_irq) begin
        irq_status[5] = 1'b1;
        irq_known[5]  = 1'b1;
        irq_settle[5] = Never;
      end
      ignored_packets++;
    endfunction

    function void ignored_word(input int unsigned word_index, input logic [WordWidth-1:0] data);
      if (word_index != 0) return;
      prefix = data;
      ignored_prefix_seen = 1'b1;
    endfunction

    function void ignore_trailer(input longint now);
      ignored_open = 1'b0;
      if (now + SettleCycles > stream_settle) stream_settle = now + SettleCycles;
      if (ignored_irq) irq_settle[5] = now + SettleCycles + 2;
      if (ignored_opcode != OP_STREAM || !ignored_prefix_seen) return;
      if (prefix[26]) append_invalid(prefix[11:0]);
      if (prefix[27]) append_invalid(prefix[23:12]);
    endfunction

    function void scan_trailer(input bit good, input longint now);
      if (ignored_open) begin
        ignore_trailer(now);
        return;
      end
      if (!scan_open) return;
      note($sformatf("trailer of opcode %0d good %0b at %0d", scan_opcode, good, now));
      scan_open = 1'b0;
      if (scan_opcode == OP_STREAM) stream_trailer(good && !overrun_open, now);
      else if (good) capture_trailer(now);
      overrun_open = 1'b0;
    endfunction

    // memory test request with no memory present, and repair actions
    function void mbist_request(input longint now);
      int unsigned code;
      code = 0;
      if (active || now <= capture_end) code = 1;
      else if (in_session(now)) code = 2;
      else if (!mbist_legal(command_words)) code = 3;
      else if (now == action_edge + 1) code = 4;
      if (code != 0) begin
        record_error(ERROR_PACKET, code, now);
        mbist_refusals++;
        return;
      end
      mbist_select = command_words[0];
      mbist_setup  = command_words[1];
      command_edge = now;
      session_edge = now;
      mbist_accepts++;

      // with memories to test, the session runs on the lanes that the scheduler grants
      if (memories != null && memories.tested_set(command_words[0]) != '0) begin
        note($sformatf("session with memories %h at %0d", memories.tested_set(command_words[0]),
                       now));
        mbist_done = 1'b0;
        foreach (memories.repairs[m]) memories.repairs[m] = repair_reg(m);
        memories.accept(now - 1, command_words);
        irq_settle[1] = Never;
        irq_settle[2] = Never;
        if (!enable_history[0]) begin
          note($sformatf("session stopped in its counting cycle at %0d", now));
          memories.stop(now);
          stop_edge = now + 1;
          mbist_stops++;
        end
        return;
      end
      if (memories != null) begin
        memories.lanes_requested = 0;
        memories.lanes_granted = 0;
        memories.lanes_unsure = 1'b0;
      end
      mbist_done = 1'b1;
      irq_event(0, now, IrqSettle);

      // the engine counts the selected memories in the cycle after the trailer, where it can
      // already see a disable that the router did not see for the trailer
      if (!enable_history[0]) begin
        note($sformatf("session stopped in its counting cycle at %0d", now));
        stop_edge = now + 1;
        mbist_stops++;
      end
    endfunction

    // an APB write beside a REPAIR or MBIST trailer of its cycle is refused, even when the packet
    // itself is refused
    function void action_request(input logic [WordWidth-1:0] data, input bit packet,
                                 input longint now);
      int unsigned code;
      note($sformatf("action %h at %0d", data, now));
      code = 0;
      if (in_session(now)) code = 2;
      else if (!packet && now == mbist_trailer_edge) code = 2;
      else if (!packet && now == repair_trailer_edge) code = 4;
      else if (now == action_edge + 1) code = 4;
      else if (data[31:4] != '0 || data[3:0] > 4'd3) code = 6;
      if (code != 0) begin
        refuse_action(code, now);
        actions_refused++;
        return;
      end
      action_edge   = now;
      action_code   = data[3:0];
      action_unsure = settling(now) || active;
      actions_accepted++;
    endfunction

    // REPAIR action 1, for every memory without an unrepairable flag
    function void soft_repair(input longint now);
      foreach (memories.store[m]) begin
        enf_repair_reg_t slots = memories.store[m].slots;
        if (memories.unrepairable[m]) continue;
        if (slots.row0_enable) set_slot(m, 0, slots.row0);
        if (slots.row1_enable) set_slot(m, 1, slots.row1);
        if (slots.column0_enable) set_slot(m, 2, {1'b0, slots.column0});
        if (slots.column1_enable) set_slot(m, 3, {1'b0, slots.column1});
        memories.store[m].slots = '0;
      end
      repair_change_edge = now;
      repair_check_edge  = now;
    endfunction

    function void set_slot(input int unsigned memory, input int unsigned slot,
                           input logic [RowWidth-1:0] address);
      slot_address[memory][slot] = address;
      slot_enable[memory][slot]  = 1'b1;
      slot_fused[memory][slot]   = 1'b0;
    endfunction

    // a request latched at edge t runs its action in cycle t, so the effect shows from edge t+1
    function void run_action(input longint now);
      if (trace) note($sformatf("action %0d runs, effect from %0d", action_code, now));
      if (memories != null) memories.quiet_from = now;
      case (action_code)
        4'd1: begin
          if (memories != null && memories.pending_mask() != '0) soft_repair(now);
        end
        4'd2: begin
          if (memories != null) begin
            foreach (memories.store[m]) memories.store[m] = '0;
            memories.unrepairable = '0;
            memories.unrepairable_unsure = '0;
          end
          foreach (slot_enable[m, s]) begin
            if (slot_enable[m][s] && !slot_fused[m][s]) begin
              slot_enable[m][s]  = 1'b0;
              slot_address[m][s] = '0;
              repair_check_edge  = now;
            end
          end
        end
        4'd3: begin
          results_unsure = action_unsure;
          sticky = '0;
          foreach (log_entries[i]) begin
            log_entries[i] = '0;
            log_shown[i] = 1'b0;
            log_tag[i] = 0;
          end
          log_used = 0;
          overflow = 0;
          invalid_list.delete();
          invalid_count = 0;
          unobserved_list.delete();
          unobserved_count = 0;
          stream_error = 1'b0;
          capture_overrun = 1'b0;
          mbist_done = 1'b0;
          if (memories != null) begin
            memories.log_entries.delete();
            memories.log_overflow = 0;
            memories.tested = '0;
            memories.failed = '0;
            memories.mbist_fail = 1'b0;
          end
        end
        default: ;
      endcase
    endfunction

    // one rising edge starts with the stop of a session and the power and enable inputs, so that
    // a CFG_COMMIT write of the edge can act before the word that the node latches
    function void begin_edge(input bit power_in, input bit enable_in, input longint now);
      record_action_errors(now);
      if (now == stop_edge && !partition_off) record_error(ERROR_STOP, 7, now);
      sample(power_in, enable_in, now);
      if (memories == null) return;

      // a power-off sampled at edge e holds the partition in reset from cycle e+1
      if (memories.open && !memories.cut && !power_history[1]) begin
        note($sformatf("session lost to a power-off at %0d", now));
        memories.power_cut(now - 1);
      end
      if (memories.testing(now) && !enable_history[0]) begin
        note($sformatf("session stopped by a disable at %0d", now));
        memories.stop(now);
        stop_edge = now + 1;
        mbist_stops++;
      end
    endfunction

    // the router step, then the action that the last edge requested
    function enf_ring_word_t step(input enf_ring_word_t word, input longint now,
                                  inout logic [WordWidth-1:0] care);
      enf_ring_word_t out_word;
      out_word = route(word, now, care);
      if (now == action_edge + 1) run_action(now);
      return out_word;
    endfunction

    function void sample(input bit power_in, input bit enable_in, input longint now);
      if (power_in != power_history[0]) begin
        if (trace) note($sformatf("power %0b sampled at %0d", power_in, now));
        power_change_edge = now;
      end
      if (enable_in != enable_history[0]) begin
        if (trace) note($sformatf("enable %0b sampled at %0d", enable_in, now));
        enable_change_edge = now;
      end
      power_history  = {power_history[4:0], power_in};
      enable_history = {enable_history[0], enable_in};

      if (!power_applied()) begin
        if (!partition_off) begin
          note($sformatf("partition off at %0d", now));
          drop_partition_events(now);
          reset_partition();
        end
        partition_off = 1'b1;
      end else begin
        partition_off = 1'b0;
      end
      if (power_history[3] && !power_applied()) begin
        set_results_lost(now);
        power_drops++;
      end
    endfunction

    // data ring at one rising edge; care marks the data bits that are checked
    function enf_ring_word_t route(input enf_ring_word_t word, input longint now,
                                   inout logic [WordWidth-1:0] care);
      enf_ring_word_t out_word;
      accept_e available;
      accept_e previous;
      int unsigned slot;

      if (!power_applied() || !enable_history[1]) available = ACCEPT_NO;
      else if (&power_history[5:2]) available = ACCEPT_YES;
      else available = ACCEPT_UNKNOWN;

      previous = accept;
      if (word.valid && word.kind == KIND_HEADER) begin
        accept = available;
      end else if (available == ACCEPT_NO) begin
        accept = ACCEPT_NO;
      end else if (available == ACCEPT_UNKNOWN && accept == ACCEPT_YES) begin
        accept = ACCEPT_UNKNOWN;
      end

      // a packet cut by the node becoming unavailable counts as one with a bad trailer
      if (previous == ACCEPT_YES && accept == ACCEPT_NO && in_packet && match) begin
        scan_trailer(1'b0, now);
        seen = '0;
      end

      out_word = word;
      if (!word.valid) return out_word;

      unique case (word.kind)
        KIND_HEADER: begin
          if (trace) note($sformatf("header %h at %0d, accept %s", word.data, now, accept.name()));
          header = enf_header_t'(word.data);
          match = destination(header);
          index = 0;
          seen = '0;
          in_packet = 1'b1;
          scan_open = 1'b0;
          ignored_open = 1'b0;
          if (cfg_stage_edge == now && accept == ACCEPT_YES) begin
            note($sformatf("header %h sees the commit of its edge", word.data));
            commits_at_header++;
          end
          if (match && accept == ACCEPT_YES) scan_header(header, now);
        end

        KIND_PAYLOAD: begin
          slot = index;
          index++;
          if (header.opcode == OP_STATUS) begin
            if ((header.dest_mode == DEST_GROUP || header.dest_mode == DEST_BROADCAST) &&
                slot == id + 1) begin
              if (decided("summary word")) begin
                if (accept == ACCEPT_NO) begin
                  out_word.data = unavailable_word();
                  care = '1;
                  unavailable_fills++;
                end else if (match) begin
                  ring_fill = 1'b1;
                  out_word.data = node_word(now, care);
                  ring_fill = 1'b0;
                  status_fills++;
                end
              end
            end else if (header.dest_mode == DEST_UNICAST && int'(header.dest) == id &&
                         slot >= 1 && slot <= PageWords) begin
              if (decided("page word")) begin
                if (accept == ACCEPT_NO) begin
                  out_word.data = unavailable_word();
                  care = '1;
                  unavailable_fills++;
                end else begin
                  ring_fill = 1'b1;
                  out_word.data = page_word(page, slot, now, care);
                  ring_fill = 1'b0;
                  page_fills[page]++;
                end
              end
            end
            if (slot == 0) begin
              page = word.data[3:0];
              clear_lost = word.data[31];
            end
          end else if (match && accept != ACCEPT_NO && decided("packet word")) begin
            unique case (header.opcode)
              OP_CFG: begin
                if (slot < 3) begin
                  shadow[slot] = word.data;
                  seen[slot]   = 1'b1;
                end
              end
              OP_STREAM: begin
                if (scan_open) out_word.data = stream_word(slot, word.data, now, care);
                else if (ignored_open) ignored_word(slot, word.data);
              end
              OP_MBIST, OP_REPAIR: if (slot < 10) command_words[slot] = word.data;
              default: ;
            endcase
          end
        end

        KIND_TRAILER: begin
          if (trace) begin
            note($sformatf(
                 "trailer ok %0b at %0d, match %0b accept %s",
                 word.trailer_ok,
                 now,
                 match,
                 accept.name()
                 ));
          end
          if (match && accept != ACCEPT_NO && decided("trailer")) begin
            unique case (header.opcode)
              OP_CFG: begin
                if (word.trailer_ok && seen == 3'b111) begin
                  if (cfg_stage_edge == now) discard_commit(now);
                  commit_config(shadow, now);
                  cfg_packet_edge = now;
                end
              end
              OP_STREAM, OP_CAPTURE: scan_trailer(word.trailer_ok, now);
              OP_MBIST:
              if (word.trailer_ok) begin
                mbist_trailer_edge = now;
                mbist_request(now);
              end
              OP_REPAIR: begin
                // the action would run in the first cycle of the partition reset
                if (word.trailer_ok && power_history[1]) begin
                  repair_trailer_edge = now;
                  action_request(command_words[0], 1'b1, now);
                end else if (word.trailer_ok) begin
                  note($sformatf("action lost to a power-off at %0d", now));
                end
              end
              default: ;
            endcase
          end
          if (header.opcode == OP_STATUS && header.dest_mode == DEST_UNICAST &&
              int'(header.dest) == id && accept != ACCEPT_NO && word.trailer_ok && clear_lost) begin
            if (decided("clear of results lost")) begin
              if (results_lost) lost_clears++;
              results_lost = 1'b0;
            end
          end
          accept = ACCEPT_NO;
          in_packet = 1'b0;
          header = '0;
        end

        default: ;
      endcase
      if (care != '1 && word.kind == KIND_PAYLOAD) masked_words++;
      return out_word;
    endfunction

    // node registers
    static function int register_part(input int unsigned register);
      if (register <= 5) return 1;
      if (register >= 8 && register <= 13) return 2;
      if (register >= 16 && register <= 31) return 2;
      if (register >= 64 && register <= 127) return 1;
      return 0;
    endfunction

    function bit available_now();
      return power_applied() && &power_history[5:2] && enable_history[1];
    endfunction

    function logic [WordWidth-1:0] register_value(
        input int unsigned register, input logic [WordWidth-1:0] data, input longint now,
        output logic [WordWidth-1:0] care);
      logic [WordWidth-1:0] word;
      word = '0;
      care = '1;
      case (register)
        0: begin
          word[5:0] = 6'(id);
          word[6]   = power_applied();
          word[7]   = enable_history[1];
          word[8]   = available_now();
          word[9]   = results_lost;
          if (power_unsure(now) || now < enable_change_edge + PowerWindow) care[8:6] = '0;
        end
        1: begin
          if (available_now()) word = node_word(now, care);
          else word = unavailable_word();
          if (power_unsure(now) || now < enable_change_edge + PowerWindow) care = '0;
        end
        2: begin
          word[NodeIrqBits-1:0] = irq_status;
          for (int b = 0; b < NodeIrqBits; b++) begin
            if (!irq_known[b] || now < irq_settle[b]) care[b] = 1'b0;
          end
        end
        3: word[NodeIrqBits-1:0] = irq_enable;
        4: begin
          if (memories != null) begin
            word = memories.unrepairable;
            care = memories.settled(now) ? ~memories.unrepairable_unsure : '0;
          end
        end
        8, 9, 10: word = cfg_stage[register-8];
        default: begin
          if (register >= 16 && register <= 31) begin
            word = page_word(data[3:0], register - 15, now, care);
            // the command error code and count do not depend on the enable
            if (power_unsure(now)) care = '0;
            else if (now < enable_change_edge + PowerWindow)
              care &= data[3:0] == 4'd4 && register == 16 ? 32'h00FF_1E00 : '0;
          end else if (register >= 64) begin
            word = repair_word((register - 64) / 2, register % 2 == 1);
            if (memories != null && register % 2 == 1 && !flag_settled((register - 64) / 2, now))
              care[31] = 1'b0;
          end
        end
      endcase
      return word;
    endfunction

    function void register_write(input int unsigned register, input logic [WordWidth-1:0] data,
                                 input longint now);
      if (trace) note($sformatf("write %02h %h at %0d", register, data, now));
      case (register)
        0: if (data[9] && !(power_history[3] && !power_applied())) results_lost = 1'b0;
        2: begin
          for (int b = 0; b < NodeIrqBits; b++) begin
            if (!data[b]) continue;
            irq_known[b]  = now >= irq_settle[b];
            irq_status[b] = 1'b0;
          end
          irq_enable_edge = now;
        end
        3: begin
          irq_enable = data[NodeIrqBits-1:0];
          irq_enable_edge = now;
        end
        5: begin
          if (data[0]) begin
            foreach (slot_fused[m, s]) begin
              if (slot_fused[m][s]) begin
                slot_fused[m][s]   = 1'b0;
                slot_enable[m][s]  = 1'b0;
                slot_address[m][s] = '0;
                repair_change_edge = now;
              end
            end
          end
        end
        8, 9, 10: cfg_stage[register-8] = data;
        11: if (data[0]) stage_commit(now);
        12: begin
          if (power_history[1]) action_request(data, 1'b0, now);
          else note($sformatf("action write lost to a power-off at %0d", now));
        end
        13: begin
          if (memories != null && power_history[1]) begin
            memories.store_remove(data[4:0], data[11:8]);
            memories.quiet_from = now;
          end
        end
        default: ;
      endcase
    endfunction

    // A commit write that reached the node in the cycle before a CFG trailer in its hop register
    // is discarded, so the model takes back the commit that it applied before the word of this
    // edge. Interrupt bit 4 then rises only for a refused packet after a legal configuration.
    function void discard_commit(input longint now);
      note($sformatf("commit discarded for the CFG trailer at %0d", now));
      commits_under_trailer++;
      stage_commits--;
      cfg_commits--;
      if (config_error) cfg_refusals--;
      cfg_words = cfg_before;
      config_valid = valid_before;
      config_error = stage_error_before;
      irq_status[4] = irq_status_before;
      irq_known[4] = irq_known_before;
      irq_settle[4] = irq_settle_before;
      cfg_stage_edge = -100;
    endfunction

    // A commit write latched at edge t reached the node in cycle t-1, the cycle of a CFG trailer
    // latched at edge t-1, and is then lost to the packet. Otherwise it is in force for the header
    // latched at edge t, so the testbench applies it before the word of that edge.
    function void stage_commit(input longint now);
      if (cfg_packet_edge == now - 1) begin
        note($sformatf("commit lost to the CFG trailer of its cycle at %0d", now));
        commits_lost_to_trailer++;
        return;
      end
      stage_error_before = config_error;
      cfg_before = cfg_words;
      valid_before = config_valid;
      irq_status_before = irq_status[4];
      irq_known_before = irq_known[4];
      irq_settle_before = irq_settle[4];
      commit_config(cfg_stage, now);
      cfg_stage_edge = now;
      stage_commits++;
    endfunction

    function void merge(input logic [CtrlAddrWidth-1:0] address, input logic [WordWidth-1:0] data,
                        input longint now);
      int unsigned memory = address[4:0];
      int unsigned slot = address[6:5];
      note($sformatf("merge %h %h at %0d", address, data, now));
      slot_address[memory][slot] = slot >= 2 ? {1'b0, data[7:0]} : data[8:0];
      slot_enable[memory][slot] = data[9];
      slot_fused[memory][slot] = data[10];
      repair_change_edge = now;
    endfunction

    // interrupt line, or -1 while the model cannot tell
    function int irq_line(input longint now);
      if (now < irq_enable_edge + IrqSettle) return -1;
      for (int b = 0; b < NodeIrqBits; b++) begin
        if (irq_enable[b] && (!irq_known[b] || now < irq_settle[b])) return -1;
      end
      return (irq_status & irq_enable) != '0;
    endfunction
  endclass

endpackage

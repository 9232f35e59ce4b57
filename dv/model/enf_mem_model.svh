localparam int MemSettleCycles = 24;

// Set by the testbench top from its build parameter.
bit mem_enable_bira = 1'b1;

typedef struct {
  int unsigned direction;
  int unsigned ops[$];
} enf_march_element_t;

// March elements of an MBIST packet; ops 0 r0, 1 r1, 2 w0, 3 w1
function automatic void march_elements(input logic [WordWidth-1:0] setup,
                                       input logic [WordWidth-1:0] words[8],
                                       ref enf_march_element_t list[$]);
  enf_march_element_t element;
  list.delete();
  case (setup[11:9])
    ALG_MARCH_C_MINUS: begin
      element.direction = DIR_UP;
      element.ops = '{MARCH_W0};
      list.push_back(element);
      element.ops = '{MARCH_R0, MARCH_W1};
      list.push_back(element);
      element.ops = '{MARCH_R1, MARCH_W0};
      list.push_back(element);
      element.direction = DIR_DOWN;
      element.ops = '{MARCH_R0, MARCH_W1};
      list.push_back(element);
      element.ops = '{MARCH_R1, MARCH_W0};
      list.push_back(element);
      element.direction = DIR_UP;
      element.ops = '{MARCH_R0};
      list.push_back(element);
    end
    ALG_MATS_PLUS: begin
      element.direction = DIR_UP;
      element.ops = '{MARCH_W0};
      list.push_back(element);
      element.ops = '{MARCH_R0, MARCH_W1};
      list.push_back(element);
      element.direction = DIR_DOWN;
      element.ops = '{MARCH_R1, MARCH_W0};
      list.push_back(element);
    end
    default: begin
      for (int e = 0; e < int'(setup[15:12]) && e < MarchElements; e++) begin
        element.direction = words[e][1:0] == DIR_DOWN ? DIR_DOWN : DIR_UP;
        element.ops.delete();
        for (int o = 0; o <= int'(words[e][3:2]); o++) element.ops.push_back(words[e][4+3*o+:3]);
        list.push_back(element);
      end
    end
  endcase
endfunction

// lowest command error code of an MBIST packet's fields, or 0
function automatic int mbist_field_error(input logic [WordWidth-1:0] setup,
                                         input logic [WordWidth-1:0] words[8]);
  if (setup[2:0] < 1 || setup[2:0] > LaneCount) return CMD_ERR_ILLEGAL;
  if (setup[7:4] == '0) return CMD_ERR_ILLEGAL;
  if (setup[3] || setup[31:16] != '0) return CMD_ERR_ILLEGAL;
  if (setup[11:9] > ALG_MATS_PLUS) return CMD_ERR_ILLEGAL;
  if (setup[11:9] == ALG_PROGRAM) begin
    if (setup[15:12] < 1 || setup[15:12] > MarchElements) return CMD_ERR_ILLEGAL;
    for (int e = 0; e < int'(setup[15:12]); e++) begin
      if (words[e][1:0] == 2'd3 || words[e][31:16] != '0) return CMD_ERR_ILLEGAL;
      for (int o = 0; o <= int'(words[e][3:2]); o++) begin
        if (words[e][4+3*o+:3] > 3'd3) return CMD_ERR_ILLEGAL;
      end
    end
  end
  return CMD_ERR_NONE;
endfunction

// Outcome of one memory test: its fail records in March order with the index of the read that
// failed, the number of operations, and the BIRA results
class enf_mem_test;
  int unsigned memory;
  enf_mem_log_entry_t records[$];
  longint record_ops[$];
  longint length;
  enf_bira_result_t result;
  bit exhaustive_repairable;
endclass

// Lanes of one session. Lanes 0 to g-1 take the memories in increasing order, each whenever it
// is free, and lanes free in one cycle take theirs in lane order. Cycles count from the start of
// the lanes: a memory started in cycle s has operation k in cycle s+3+k, its record of operation
// k in cycle s+8+k and its done pulse in cycle s+8+T, and the lane starts again in cycle s+9+T.
class enf_lane_plan;
  int unsigned lanes;
  int unsigned memories[$];
  int unsigned lane_of[int];
  longint start_of[int];
  longint length_of[int];
  longint last_done;

  function void build(input int unsigned lanes, input int unsigned memories[$],
                      input longint lengths[$]);
    longint free_at[LaneCount];
    this.lanes = lanes == 0 ? 1 : lanes;
    this.memories = memories;
    lane_of.delete();
    start_of.delete();
    length_of.delete();
    last_done = -1;
    foreach (free_at[l]) free_at[l] = 0;
    foreach (memories[i]) begin
      int unsigned best = 0;
      int unsigned m = memories[i];
      for (int unsigned l = 1; l < this.lanes; l++) if (free_at[l] < free_at[best]) best = l;
      lane_of[m]   = best;
      start_of[m]  = free_at[best];
      length_of[m] = lengths[i];
      free_at[best] += 9 + lengths[i];
      if (done_cycle(m) > last_done) last_done = done_cycle(m);
    end
  endfunction

  function longint first_operation(input int unsigned m);
    return start_of[m] + 3;
  endfunction

  function longint record_cycle(input int unsigned m, input longint operation);
    return start_of[m] + 8 + operation;
  endfunction

  function longint done_cycle(input int unsigned m);
    return start_of[m] + 8 + length_of[m];
  endfunction
endclass

// The test scheduler cycle by cycle, for sessions whose requests and memories are known. Each
// cycle it looks at the first node at or after the pointer that requests without a grant and
// grants it min(request, cap) lanes from the next cycle when the lanes in use allow it. A grant
// holds until the request falls, two cycles after the last done pulse, and is 0 from the cycle
// after. The lanes start two cycles after the grant first appears.
class enf_mem_schedule;
  int unsigned node_count;
  int unsigned pointer;
  int unsigned cap_from[longint];

  // sessions, by node
  longint request_cycle[int];
  int unsigned requested[int];
  int unsigned memories[int][$];
  longint lengths[int][$];
  longint stop_cycle[int];

  // outcome
  longint grant_cycle[int];
  int unsigned granted[int];
  longint lane_start[int];
  enf_lane_plan plan[int];
  longint fall_cycle[int];
  int unsigned peak_lanes;
  longint end_cycle;

  function new(input int unsigned node_count);
    this.node_count = node_count;
    pointer = 0;
    peak_lanes = 0;
    cap_from[0] = 8;
  endfunction

  // a cap written to BIST_CAP that applies to the decisions of a cycle and later
  function void set_cap(input longint cycle, input int unsigned cap);
    cap_from[cycle] = cap == 0 ? 1 : cap;
  endfunction

  function int unsigned cap_at(input longint cycle);
    int unsigned cap = 8;
    foreach (cap_from[from]) if (from <= cycle) cap = cap_from[from];
    return cap;
  endfunction

  // a session with memories whose request is first raised in a cycle
  function void request(input int unsigned node, input longint cycle, input int unsigned lanes,
                        input int unsigned list[$], input longint list_lengths[$]);
    request_cycle[node] = cycle;
    requested[node] = lanes < list.size() ? lanes : list.size();
    memories[node] = list;
    lengths[node] = list_lengths;
    grant_cycle.delete(node);
    fall_cycle.delete(node);
    stop_cycle.delete(node);
  endfunction

  // the cycle in which the engine of a node first sees a disable; its request falls after it
  function void stop(input int unsigned node, input longint cycle);
    stop_cycle[node] = cycle;
  endfunction

  function bit requesting(input int unsigned node, input longint cycle);
    if (!request_cycle.exists(node) || cycle < request_cycle[node]) return 1'b0;
    if (stop_cycle.exists(node) && cycle > stop_cycle[node]) return 1'b0;
    return !fall_cycle.exists(node) || cycle < fall_cycle[node];
  endfunction

  function int unsigned grant_at(input int unsigned node, input longint cycle);
    if (!grant_cycle.exists(node) || cycle < grant_cycle[node]) return 0;
    if (cycle > last_request_cycle(node) + 1) return 0;
    return granted[node];
  endfunction

  function longint last_request_cycle(input int unsigned node);
    longint last = fall_cycle.exists(node) ? fall_cycle[node] - 1 : 64'h3FFF_FFFF_FFFF_FFFF;
    if (stop_cycle.exists(node) && stop_cycle[node] < last) last = stop_cycle[node];
    return last;
  endfunction

  // runs every session that has not been granted yet to its release
  function void run();
    longint cycle = 64'h3FFF_FFFF_FFFF_FFFF;
    bit open = 1'b1;
    foreach (request_cycle[k])
    if (!grant_cycle.exists(k) && request_cycle[k] < cycle) cycle = request_cycle[k];
    if (cycle == 64'h3FFF_FFFF_FFFF_FFFF) return;
    while (open) begin
      int unsigned in_use = 0;
      int unsigned cap = cap_at(cycle);
      open = 1'b0;
      foreach (request_cycle[k]) begin
        in_use += grant_at(k, cycle);
        if (grant_cycle.exists(
                k
            ) ? cycle <= last_request_cycle(
                k
            ) + 1 : !stop_cycle.exists(
                k
            ) || cycle <= stop_cycle[k]) begin
          open = 1'b1;
        end
      end
      if (in_use > peak_lanes) peak_lanes = in_use;
      for (int unsigned step = 0; step < node_count; step++) begin
        int unsigned k = (pointer + step) % node_count;
        int unsigned lanes;
        if (!requesting(k, cycle) || grant_cycle.exists(k)) continue;
        lanes = requested[k] < cap ? requested[k] : cap;
        if (in_use + lanes <= cap) begin
          grant_cycle[k] = cycle + 1;
          granted[k] = lanes;
          lane_start[k] = cycle + 3;
          plan[k] = new();
          plan[k].build(lanes, memories[k], lengths[k]);
          fall_cycle[k] = lane_start[k] + plan[k].last_done + 2;
          pointer = (k + 1) % node_count;
        end
        break;
      end
      end_cycle = cycle;
      cycle++;
    end
  endfunction

  // first operation of a memory, in absolute cycles
  function longint first_operation(input int unsigned node, input int unsigned memory);
    return lane_start[node] + plan[node].first_operation(memory);
  endfunction
endclass

// Memory content and the outcome of every accepted MBIST packet, shared by the candidate
// worlds of the reference model so that each session is simulated once.
class enf_mem_context;
  int unsigned node_count;
  enf_sram_array arrays[int];
  int unsigned generation;
  enf_mem_test sessions[string][$];
  enf_spare_alloc alloc;
  bit trace;
  int unsigned misses;
  string miss_cases[$];
  int unsigned bist_cap = 8;
  int unsigned cap_from[longint];

  function new(input int unsigned node_count);
    this.node_count = node_count;
    generation = '1;
    alloc = new();
    trace = $test$plusargs("enf_mem_trace");
  endfunction

  // BIST_CAP written at an edge, for the grant decisions of that cycle and later
  function void set_cap(input longint cycle, input int unsigned cap);
    bist_cap = cap == 0 ? 1 : cap;
    cap_from[cycle] = bist_cap;
  endfunction

  function int unsigned cap_at(input longint cycle);
    int unsigned cap = 8;
    foreach (cap_from[from]) begin
      if (from > cycle) break;
      cap = cap_from[from];
    end
    return cap;
  endfunction

  // the model's own copy of every memory, kept in step with the test's setup
  function enf_sram_array array(input int unsigned node, input int unsigned memory);
    int key = enf_sram_setup::key(node, memory);
    if (generation != sram_setup.generation) begin
      generation = sram_setup.generation;
      foreach (arrays[k]) begin
        enf_mem_desc_t desc = sram_setup.desc_of(k / MemPerNode, k % MemPerNode);
        if (desc != arrays[k].desc) arrays[k].configure(desc);
        sram_setup.faults_of(k / MemPerNode, k % MemPerNode, arrays[k].faults);
      end
    end
    if (!arrays.exists(key)) begin
      arrays[key] = new();
      arrays[key].configure(sram_setup.desc_of(node, memory));
      sram_setup.faults_of(node, memory, arrays[key].faults);
    end
    return arrays[key];
  endfunction

  enf_sram_array saved[int];

  function void save_array(input int unsigned node, input int unsigned memory);
    saved[enf_sram_setup::key(node, memory)] = array(node, memory).copy();
  endfunction

  function void restore_array(input int unsigned node, input int unsigned memory);
    int key = enf_sram_setup::key(node, memory);
    if (!saved.exists(key)) return;
    arrays[key] = saved[key].copy();
    sram_setup.faults_of(node, memory, arrays[key].faults);
  endfunction

  function logic [MemDataWidth-1:0] background_word(
      input enf_sram_array array, input int unsigned address, input int unsigned background);
    logic [MemDataWidth-1:0] word;
    int unsigned row = address >> array.mux_log2;
    int unsigned offset = address & ((1 << array.mux_log2) - 1);
    word = '0;
    for (int unsigned d = 0; d < array.width; d++) begin
      int unsigned column = (d << array.mux_log2) | offset;
      case (background)
        BG_SOLID: word[d] = 1'b0;
        BG_CHECKERBOARD: word[d] = (row + column) % 2;
        BG_ROW_STRIPE: word[d] = row % 2;
        default: word[d] = column % 2;
      endcase
    end
    return word;
  endfunction

  function int unsigned address_at(input enf_sram_array array, input int unsigned position,
                                   input bit fast_row);
    int unsigned rows = array.rows;
    if (!fast_row) return position;
    return (position % rows) * (1 << array.mux_log2) + position / rows;
  endfunction

  // runs the algorithm over one memory with the repair applied, as the engine and collar would
  function void run_memory(input int unsigned node, input enf_mem_test test,
                           input logic [WordWidth-1:0] setup, input enf_march_element_t march[$],
                           input enf_repair_reg_t repair);
    enf_sram_array array = this.array(node, test.memory);
    logic [MemDataWidth-1:0] mask;
    bit fast_row = !setup[8];
    longint operation = 0;
    mask = array.width >= MemDataWidth ? '1 : (MemDataWidth'(1) << array.width) - 1;
    for (int unsigned background = 0; background < BackgroundCount; background++) begin
      if (!setup[4+background]) continue;
      foreach (march[e]) begin
        for (int unsigned position = 0; position < array.words; position++) begin
          int unsigned address;
          logic [MemDataWidth-1:0] pattern;
          address = address_at(
              array,
              march[e].direction == DIR_DOWN ? array.words - 1 - position : position,
              fast_row
          );
          pattern = background_word(array, address, background);
          foreach (march[e].ops[o]) begin
            logic [MemDataWidth-1:0] data;
            case (march[e].ops[o])
              MARCH_W0, MARCH_W1: begin
                data = march[e].ops[o] == MARCH_W1 ? ~pattern & mask : pattern;
                array.write(address, data, repair);
              end
              default: begin
                logic [MemDataWidth-1:0] expected;
                logic [MemDataWidth-1:0] diff;
                expected = march[e].ops[o] == MARCH_R1 ? ~pattern & mask : pattern;
                diff = (array.read(address, repair) ^ expected) & mask;
                if (diff != '0) begin
                  test.records.push_back(record(array, test.memory, address, diff, e, background));
                  test.record_ops.push_back(operation);
                end
              end
            endcase
            operation++;
          end
        end
      end
    end
    test.length = operation;
  endfunction

  // hash of the first operations of a memory test, for a test that was stopped
  function longint unsigned prefix_hash(input int unsigned node, input int unsigned memory,
                                        input logic [WordWidth-1:0] setup,
                                        input enf_march_element_t march[$], input longint limit);
    enf_sram_array array = this.array(node, memory);
    logic [MemDataWidth-1:0] mask;
    longint unsigned hash = enf_sram_burst::HashStart;
    longint operation = 0;
    bit fast_row = !setup[8];
    mask = array.width >= MemDataWidth ? '1 : (MemDataWidth'(1) << array.width) - 1;
    for (int unsigned background = 0; background < BackgroundCount; background++) begin
      if (!setup[4+background]) continue;
      foreach (march[e]) begin
        for (int unsigned position = 0; position < array.words; position++) begin
          int unsigned address = address_at(
              array,
              march[e].direction == DIR_DOWN ? array.words - 1 - position : position,
              fast_row
          );
          logic [MemDataWidth-1:0] pattern = background_word(array, address, background);
          foreach (march[e].ops[o]) begin
            if (operation >= limit) return hash;
            if (march[e].ops[o] == MARCH_W0)
              hash = enf_sram_burst::fold(hash, 1'b1, address, pattern);
            else if (march[e].ops[o] == MARCH_W1) begin
              hash = enf_sram_burst::fold(hash, 1'b1, address, ~pattern & mask);
            end else hash = enf_sram_burst::fold(hash, 1'b0, address, '0);
            operation++;
          end
        end
      end
    end
    return hash;
  endfunction

  function enf_mem_log_entry_t record(
      input enf_sram_array array, input int unsigned memory, input int unsigned address,
      input logic [MemDataWidth-1:0] diff, input int element, input int unsigned background);
    enf_mem_log_entry_t entry;
    int unsigned count;
    entry = '0;
    entry.valid = 1'b1;
    entry.background = enf_background_e'(background);
    entry.element = element;
    entry.memory = memory;
    entry.row = address >> array.mux_log2;
    entry.address = address;
    count = 0;
    for (int unsigned d = 0; d < array.width; d++) begin
      if (!diff[d]) continue;
      if (count == 0) begin
        entry.column0_valid = 1'b1;
        entry.column0 = (d << array.mux_log2) | (address & ((1 << array.mux_log2) - 1));
      end else if (count == 1) begin
        entry.column1_valid = 1'b1;
        entry.column1 = (d << array.mux_log2) | (address & ((1 << array.mux_log2) - 1));
      end
      count++;
    end
    entry.multi = count > 2;
    return entry;
  endfunction

  static function enf_mem_fail_t fail_of(input enf_mem_log_entry_t entry);
    enf_mem_fail_t fail;
    fail.valid = 1'b1;
    fail.multi = entry.multi;
    fail.column1_valid = entry.column1_valid;
    fail.column1 = entry.column1;
    fail.column0_valid = entry.column0_valid;
    fail.column0 = entry.column0;
    fail.row = entry.row;
    return fail;
  endfunction

  // BIRA of the specification, and the exhaustive allocator's verdict on the cells seen
  function void analyze(input int node, input enf_mem_test test, input enf_repair_reg_t applied,
                        input enf_repair_reg_t pending);
    enf_bira_model bira = new();
    enf_spare_budget budget = new();
    enf_cell_t cells[$];
    bira.start(applied, pending);
    foreach (test.records[i]) begin
      enf_mem_fail_t fail = fail_of(test.records[i]);
      bira.record(fail);
      if (fail.column0_valid) cells.push_back('{row: fail.row, column: fail.column0});
      if (fail.column1_valid) cells.push_back('{row: fail.row, column: fail.column1});
      // the third and later failing bits are not recorded, so the row stands for them
      if (fail.multi) cells.push_back('{row: fail.row, column: 1 << ColumnWidth});
    end
    test.result = bira.finish(test.memory);
    budget.from_slots(applied, pending);
    test.exhaustive_repairable = alloc.repairable(cells, budget);
    if (test.exhaustive_repairable && !test.result.repairable && test.records.size() != 0) begin
      string text = "";
      foreach (cells[i]) text = {text, $sformatf(" (%0d, %0d)", cells[i].row, cells[i].column)};
      misses++;
      miss_cases.push_back($sformatf("node %0d memory %0d, applied %h, pending %h, cells%s", node,
                                     test.memory, applied, pending, text));
    end
  endfunction
endclass

// memory test and repair state of one node, as one candidate world holds it
class enf_mem_node;
  int node;

  // always-on part
  enf_repair_reg_t repair[MemPerNode];
  logic [RepairSlots-1:0] fused[MemPerNode];
  logic [MemPerNode-1:0] unrepairable;
  // slots that a record with bad parity may or may not have merged
  logic [RepairSlots-1:0] unsure[MemPerNode];

  // partition
  enf_store_entry_t store[MemPerNode];
  bit busy;
  bit done;
  bit fail;
  int unsigned lanes_requested;
  int unsigned lanes_granted;
  logic [CmdErrorWidth-1:0] last_error;
  int unsigned error_count;
  logic [MemPerNode-1:0] select;
  logic [MemPerNode-1:0] tested;
  logic [MemPerNode-1:0] failed;
  logic [WordWidth-1:0] setup;
  enf_mem_log_entry_t log_entries[$];
  int unsigned log_overflow;
  bit log_unordered;
  int unsigned log_fixed;
  enf_mem_test last_session[$];
  enf_mem_test stopped[$];

  // session and timing
  bit session_open;
  bit session_empty;
  longint session_start;
  longint session_last;
  longint stop_cycle;
  bit lanes_pending;
  logic [WordWidth-1:0] session_elements[8];
  string session_key;
  int unsigned session_runs;
  enf_mem_test outcome[$];
  longint settle_until;
  bit indeterminate;
  bit flags_unsure;

  // stops that wait for the scheduler to reach their cycle
  bit stop_deferred;
  bit flags_deferred;
  longint flags_stop;
  enf_mem_test flags_tests[$];

  // node interrupt events of a session cut by a power-off, raised once or left open
  logic [8:0] irq_raise;
  logic [8:0] irq_open;

  // MBIST and REPAIR packet words at the node
  logic [WordWidth-1:0] words[10];
  bit stream_ignored;
  bit capture_ignored;

  // Latch edges of the last accepted action, which is in progress in that cycle, and of the last
  // MBIST and REPAIR trailers with a good CRC. A request is made in the cycle before its latch.
  longint action_latch;
  longint mbist_latch;
  longint repair_latch;

  function new(input int node);
    this.node = node;
    reset_core();
  endfunction

  function void reset_core();
    foreach (repair[m]) begin
      repair[m] = '0;
      fused[m]  = '0;
      unsure[m] = '0;
    end
    unrepairable = '0;
    session_open = 1'b0;
    reset_partition();
    flags_unsure = 1'b0;
    flags_deferred = 1'b0;
    flags_stop = -1;
    flags_tests.delete();
    irq_raise = '0;
    irq_open  = '0;
  endfunction

  function void reset_partition();
    // results that reached the always-on flags before the power-off are unknown
    if (session_open || stop_deferred) begin
      if (mem_enable_bira) begin
        foreach (outcome[i]) begin
          if (!outcome[i].result.repairable && !unrepairable[outcome[i].memory])
            flags_unsure = 1'b1;
        end
      end
    end
    foreach (store[m]) store[m] = '0;
    busy = 1'b0;
    done = 1'b0;
    fail = 1'b0;
    lanes_requested = 0;
    lanes_granted = 0;
    last_error = '0;
    error_count = 0;
    select = '0;
    tested = '0;
    failed = '0;
    setup = '0;
    log_entries.delete();
    log_overflow = 0;
    log_unordered = 1'b0;
    log_fixed = 0;
    last_session.delete();
    stopped.delete();
    session_open  = 1'b0;
    session_empty = 1'b0;
    session_last = -1;
    stop_deferred = 1'b0;
    stop_cycle = -1;
    lanes_pending = 1'b0;
    outcome.delete();
    settle_until = -1;
    indeterminate = 1'b0;
    stream_ignored = 1'b0;
    capture_ignored = 1'b0;
    foreach (words[i]) words[i] = '0;
    action_latch = -2;
    mbist_latch  = -2;
    repair_latch = -2;
  endfunction

  function enf_mem_node copy();
    enf_mem_node other = new(node);
    other.repair = repair;
    other.fused = fused;
    other.unrepairable = unrepairable;
    other.unsure = unsure;
    other.store = store;
    other.busy = busy;
    other.done = done;
    other.fail = fail;
    other.lanes_requested = lanes_requested;
    other.lanes_granted = lanes_granted;
    other.last_error = last_error;
    other.error_count = error_count;
    other.select = select;
    other.tested = tested;
    other.failed = failed;
    other.setup = setup;
    other.log_entries = log_entries;
    other.log_overflow = log_overflow;
    other.log_unordered = log_unordered;
    other.log_fixed = log_fixed;
    other.last_session = last_session;
    other.stopped = stopped;
    other.session_open = session_open;
    other.session_empty = session_empty;
    other.session_start = session_start;
    other.session_last = session_last;
    other.stop_cycle = stop_cycle;
    other.lanes_pending = lanes_pending;
    other.session_elements = session_elements;
    other.session_key = session_key;
    other.session_runs = session_runs;
    other.outcome = outcome;
    other.settle_until = settle_until;
    other.indeterminate = indeterminate;
    other.flags_unsure = flags_unsure;
    other.stop_deferred = stop_deferred;
    other.flags_deferred = flags_deferred;
    other.flags_stop = flags_stop;
    other.flags_tests = flags_tests;
    other.irq_raise = irq_raise;
    other.irq_open = irq_open;
    other.words = words;
    other.stream_ignored = stream_ignored;
    other.capture_ignored = capture_ignored;
    other.action_latch = action_latch;
    other.mbist_latch = mbist_latch;
    other.repair_latch = repair_latch;
    return other;
  endfunction

  function bit same_as(input enf_mem_node other);
    return repair == other.repair && fused == other.fused && unrepairable == other.unrepairable &&
        unsure == other.unsure &&
        store == other.store && busy == other.busy && done == other.done && fail == other.fail &&
        last_error == other.last_error && error_count == other.error_count &&
        select == other.select && tested == other.tested && failed == other.failed &&
        setup == other.setup && log_entries.size() == other.log_entries.size() &&
        log_overflow == other.log_overflow && session_open == other.session_open &&
        indeterminate == other.indeterminate && lanes_granted == other.lanes_granted &&
        lanes_pending == other.lanes_pending && session_last == other.session_last &&
        stop_deferred == other.stop_deferred && flags_deferred == other.flags_deferred &&
        irq_raise == other.irq_raise && irq_open == other.irq_open;
  endfunction

  // A session with memories ends when the test has seen it end. One without memories still holds
  // for the cycle after its trailer, so a header delivered in that cycle is ignored, and two
  // cycles more when a disable stops it there.
  function bit in_session(input longint latch);
    return session_open && !(session_empty && latch > session_last);
  endfunction

  function void advance(input longint latch);
    if (session_open && session_empty && latch > session_last) end_session();
  endfunction

  function void record_error(input int code);
    last_error = code;
    if (error_count < 255) error_count++;
  endfunction

  // results of the session, applied when it ends
  function void end_session();
    if (!session_open) return;
    session_open = 1'b0;
    busy = 1'b0;
    done = 1'b1;
    last_session = outcome;
    apply_results(outcome, lanes_granted, 64'h3FFF_FFFF_FFFF_FFFF);
    outcome.delete();
  endfunction

  function enf_lane_plan lane_plan(input enf_mem_test tests[$], input int unsigned lanes);
    enf_lane_plan plan = new();
    int unsigned memories[$];
    longint lengths[$];
    foreach (tests[i]) begin
      memories.push_back(tests[i].memory);
      lengths.push_back(tests[i].length);
    end
    plan.build(lanes, memories, lengths);
    return plan;
  endfunction

  // Results of the memories whose done pulse came by a cycle, counted from the start of the
  // lanes, and the records up to that cycle. The memory fail log takes the records of one cycle
  // in lane order.
  function void apply_results(input enf_mem_test tests[$], input int unsigned lanes,
                              input longint cutoff);
    enf_lane_plan plan = lane_plan(tests, lanes);
    int next[$];
    foreach (tests[i]) next.push_back(0);
    forever begin
      int chosen = -1;
      longint chosen_cycle = 0;
      foreach (tests[i]) begin
        longint cycle;
        if (next[i] >= tests[i].records.size()) continue;
        cycle = plan.record_cycle(tests[i].memory, tests[i].record_ops[next[i]]);
        if (cycle > cutoff) continue;
        if (chosen < 0 || cycle < chosen_cycle || (cycle == chosen_cycle &&
            plan.lane_of[tests[i].memory] < plan.lane_of[tests[chosen].memory])) begin
          chosen = i;
          chosen_cycle = cycle;
        end
      end
      if (chosen < 0) break;
      if (log_entries.size() < MemLogDepth)
        log_entries.push_back(tests[chosen].records[next[chosen]]);
      else if (log_overflow < 255) log_overflow++;
      next[chosen]++;
    end

    foreach (tests[i]) begin
      enf_mem_test test = tests[i];
      int unsigned m = test.memory;
      if (plan.done_cycle(m) > cutoff) continue;
      tested[m] = 1'b1;
      if (test.records.size() != 0) begin
        failed[m] = 1'b1;
        fail = 1'b1;
      end
      if (!mem_enable_bira) continue;
      if (!test.result.repairable) begin
        unrepairable[m] = 1'b1;
        store[m].repairable = 1'b0;
      end else begin
        store[m].slots = add_slots(store[m].slots, test.result.slots);
        store[m].repairable = test.records.size() != 0;
      end
    end
  endfunction

  static function enf_repair_reg_t add_slots(input enf_repair_reg_t slots,
                                             input enf_repair_reg_t extra);
    if (extra.row0_enable) {slots.row0_enable, slots.row0} = {1'b1, extra.row0};
    if (extra.row1_enable) {slots.row1_enable, slots.row1} = {1'b1, extra.row1};
    if (extra.column0_enable) {slots.column0_enable, slots.column0} = {1'b1, extra.column0};
    if (extra.column1_enable) {slots.column1_enable, slots.column1} = {1'b1, extra.column1};
    return slots;
  endfunction

  // A disable seen in the counting cycle of a session without memories stops it with error 7. A
  // later one finds the session over.
  function void stop_empty_session(input longint stop);
    if (stop != session_start) return;
    record_error(CMD_ERR_STOPPED);
    stop_cycle   = stop;
    session_last = session_start + 3;
  endfunction

  // A disable that stops a session with memories in a cycle, counted from the start of the lanes.
  // Done pulses and records of that cycle and earlier count. The plan takes the lanes of the
  // grant, and the page shows the lanes that the engine saw granted by the stop.
  function void stop_timed(input longint stop, input longint cutoff, input int unsigned plan_lanes,
                           input int unsigned page_lanes);
    if (!session_open) return;
    session_open = 1'b0;
    busy = 1'b0;
    done = 1'b1;
    stop_cycle = stop;
    settle_until = stop + 1 + MemSettleCycles;
    apply_results(outcome, plan_lanes, cutoff);
    lanes_granted = page_lanes;
    outcome.delete();
    record_error(CMD_ERR_STOPPED);
  endfunction

  // A power-off in a session with memories. The results that the BIRAs delivered five cycles after
  // their done pulses, by the cycle before the partition reset, have set the always-on flags. The
  // cutoff counts from the start of the lanes.
  function void power_off_flags(input longint stop, input longint cutoff, input int unsigned lanes);
    if (!session_open) return;
    cut_flags(outcome, cutoff, lanes);
    if (cutoff >= 0) cut_events(outcome, cutoff + 5, lanes);
    stop_cycle   = stop;
    session_open = 1'b0;
    outcome.delete();
  endfunction

  function void cut_flags(input enf_mem_test tests[$], input longint cutoff,
                          input int unsigned lanes);
    enf_lane_plan plan = lane_plan(tests, lanes);
    if (!mem_enable_bira) return;
    foreach (tests[i]) begin
      int unsigned m = tests[i].memory;
      if (plan.done_cycle(m) + 5 <= cutoff && !tests[i].result.repairable) unrepairable[m] = 1'b1;
    end
  endfunction

  // The partition flags drop with a power-off in cycle e, counted from the start of the lanes,
  // but the always-on interrupt status keeps the rise of mbist_fail at a completed memory with
  // records and of mbist_done at the end of the session, in cycle d+7 of the last done pulse.
  // The specification gives no cycle for mbist_fail after a done pulse, so a done pulse within
  // three cycles of the power-off leaves the event open.
  function void cut_events(input enf_mem_test tests[$], input longint power_off,
                           input int unsigned lanes);
    enf_lane_plan plan = lane_plan(tests, lanes);
    longint first_fail = 64'h3FFF_FFFF_FFFF_FFFF;
    foreach (tests[i]) begin
      if (tests[i].records.size() != 0 && plan.done_cycle(tests[i].memory) < first_fail)
        first_fail = plan.done_cycle(tests[i].memory);
    end
    if (!fail) cut_event(1, first_fail, power_off, 3);
    if (tests.size() != 0) cut_event(0, plan.last_done + 7, power_off, 0);
  endfunction

  function void cut_event(input int index, input longint visible, input longint power_off,
                          input longint margin);
    if (visible <= power_off - margin) irq_raise[index] = 1'b1;
    else if (visible <= power_off) irq_open[index] = 1'b1;
  endfunction

  // A stop whose grant the scheduler has not yet decided. The session counts as over at once,
  // and its outcome is settled once the scheduler reaches the stop cycle.
  function void defer_stop(input longint stop);
    if (!session_open) return;
    session_open  = 1'b0;
    stop_deferred = 1'b1;
    stop_cycle    = stop;
  endfunction

  // A power-off whose grant the scheduler has not yet decided. The partition state is lost in any
  // case, and the always-on flags and interrupt events wait for the grant.
  function void defer_power_off(input longint stop);
    if (!session_open) return;
    flags_deferred = 1'b1;
    flags_stop = stop;
    flags_tests = outcome;
    stop_cycle = stop;
    session_open = 1'b0;
    outcome.delete();
  endfunction

  // flags of a deferred power-off, from the cycle in which the lanes started
  function void settle_flags(input bit known, input longint lane_start, input int unsigned lanes);
    if (!flags_deferred) return;
    if (!known) begin
      flags_unsure  = 1'b1;
      irq_open[1:0] = 2'b11;
    end else if (lane_start >= 0) begin
      cut_flags(flags_tests, flags_stop - 5 - lane_start, lanes);
      cut_events(flags_tests, flags_stop - lane_start, lanes);
    end
    flags_deferred = 1'b0;
    flags_tests.delete();
  endfunction

  // A packet or action that reaches the node before a deferred stop is settled leaves the stop
  // open, as a stop of unknown timing does.
  function void abandon_deferred();
    if (!stop_deferred) return;
    stop_deferred = 1'b0;
    session_open  = 1'b1;
    stop_session();
  endfunction

  // the flags that a deferred power-off may still set are open
  function bit flags_open();
    return flags_unsure || flags_deferred;
  endfunction

  // a stop whose timing the model does not know leaves the outcome open
  function void stop_session();
    if (!session_open) return;
    if (session_empty) begin
      end_session();
      return;
    end
    if (mem_enable_bira) begin
      foreach (outcome[i]) begin
        if (!outcome[i].result.repairable && !unrepairable[outcome[i].memory]) flags_unsure = 1'b1;
      end
    end
    session_open = 1'b0;
    busy = 1'b0;
    done = 1'b1;
    stopped = outcome;
    outcome.delete();
    indeterminate = 1'b1;
    record_error(CMD_ERR_STOPPED);
  endfunction

  // MBIST packet with a good trailer
  function void mbist(input enf_mem_context ctx, input longint latch, input bit scan_busy,
                      input string key);
    int code;
    logic [WordWidth-1:0] elements[8];
    foreach (elements[i]) elements[i] = words[2+i];
    abandon_deferred();
    code = CMD_ERR_NONE;
    if (in_session(latch)) code = CMD_ERR_SESSION_BUSY;
    else if (scan_busy) code = CMD_ERR_SCAN_BUSY;
    else code = mbist_field_error(words[1], elements);
    if (code == CMD_ERR_NONE && latch - 1 == action_latch) code = CMD_ERR_ACTION_BUSY;
    mbist_latch  = latch;
    settle_until = latch + MemSettleCycles;
    if (code != CMD_ERR_NONE) begin
      record_error(code);
      if (ctx.trace) $display("memory model node %0d: MBIST refused, code %0d", node, code);
      return;
    end

    busy = 1'b1;
    done = 1'b0;
    select = words[0];
    setup = words[1];
    session_open = 1'b1;
    session_start = latch;
    session_last = latch + 1;
    stop_cycle = -1;
    lanes_pending = 1'b0;
    session_elements = elements;
    session_key = key;
    session_runs = 0;
    run_session(ctx);
  endfunction

  // every candidate world shares the one simulation of the session
  function void run_session(input enf_mem_context ctx);
    enf_march_element_t march[$];
    string key = session_runs == 0 ? session_key : $sformatf("%s/%0d", session_key, session_runs);
    march_elements(setup, session_elements, march);
    if (!ctx.sessions.exists(key)) begin
      enf_mem_test tests[$];
      for (int unsigned m = 0; m < MemPerNode; m++) begin
        enf_mem_test test;
        if (!select[m] || !ctx.array(node, m).valid) continue;

        // memory content from before the first run, for a run that starts over
        if (session_runs == 0) ctx.save_array(node, m);
        else ctx.restore_array(node, m);

        test = new();
        test.memory = m;
        ctx.run_memory(node, test, setup, march, repair[m]);
        if (mem_enable_bira) ctx.analyze(node, test, repair[m], store[m].slots);
        else
          test.result = '{
              valid: 1'b1,
              memory: m,
              failed: test.records.size() != 0,
              repairable: 1'b0,
              slots: '0
          };
        tests.push_back(test);
        if (ctx.trace) begin
          $display("memory model node %0d memory %0d: %0d fail records, BIRA %s%s", node, m,
                   test.records.size(), test.result.repairable ? "repairable" : "unrepairable",
                   test.result.repairable ? enf_mem_slots_text(test.result.slots) : "");
        end
      end
      ctx.sessions[key] = tests;
    end
    outcome = ctx.sessions[key];
    session_empty = outcome.size() == 0;

    // the page keeps the lane counts of the last session
    lanes_requested = outcome.size() < setup[2:0] ? outcome.size() : setup[2:0];
    lanes_granted = lanes_requested < ctx.bist_cap ? lanes_requested : ctx.bist_cap;
  endfunction

  // A repair command runs only while no session holds a grant, so a session that is open when
  // one changes the repair state was still waiting and tests its memories with the new state.
  function void restart_session(input enf_mem_context ctx);
    if (!session_open || session_empty) return;
    session_runs++;
    run_session(ctx);
  endfunction

  // A REPAIR trailer with a good CRC, or a write of ACTION, that the node takes in the cycle
  // before the latch. A write in the cycle of a REPAIR or MBIST trailer with a good CRC comes
  // second, whatever became of the packet.
  function int action(input longint latch, input logic [WordWidth-1:0] word,
                      input bit from_register);
    logic [3:0] code = word[3:0];
    int error = CMD_ERR_NONE;
    abandon_deferred();
    if (in_session(latch) || from_register && latch == mbist_latch) begin
      error = CMD_ERR_SESSION_BUSY;
    end else if (latch - 1 == action_latch || from_register && latch == repair_latch) begin
      error = CMD_ERR_ACTION_BUSY;
    end else if (word[31:4] != '0 || code > REPAIR_CLEAR_RESULTS) begin
      error = CMD_ERR_ACTION_CODE;
    end else if (code == REPAIR_SOFT && !mem_enable_bira) begin
      error = CMD_ERR_NO_BIRA;
    end
    if (!from_register) repair_latch = latch;
    settle_until = latch + MemSettleCycles;
    if (error != CMD_ERR_NONE) begin
      record_error(error);
      return -1;
    end
    action_latch = latch;
    case (code)
      REPAIR_SOFT: soft_repair();
      REPAIR_CLEAR_STORE: clear_bira();
      REPAIR_CLEAR_RESULTS: begin
        log_entries.delete();
        log_overflow = 0;
        log_unordered = 1'b0;
        log_fixed = 0;
        tested = '0;
        failed = '0;
        fail = 1'b0;
        done = 1'b0;
      end
      default: ;
    endcase
    return code;
  endfunction

  // Writes to the repair register, in the order that the specification gives for one cycle:
  // action 2, the clear of the fused slots, the fuse merge and soft repair.
  function void clear_bira();
    foreach (store[m]) begin
      store[m] = '0;
      for (int slot = 0; slot < RepairSlots; slot++) begin
        if (!fused[m][slot]) begin
          write_slot(m, slot, 1'b0, 1'b0, 0);
          unsure[m][slot] = 1'b0;
        end
      end
    end
    unrepairable = '0;
    flags_unsure = 1'b0;
  endfunction

  // node register REPAIR_CLEAR
  function void clear_fused();
    foreach (repair[m]) begin
      for (int slot = 0; slot < RepairSlots; slot++) begin
        // a doubtful slot is known again once both of its candidates clear alike
        if (fused[m][slot] || !slot_enabled(m, slot)) unsure[m][slot] = 1'b0;
        if (fused[m][slot]) write_slot(m, slot, 1'b0, 1'b0, 0);
      end
    end
  endfunction

  // repair-slot merge from the fuses
  function void fuse_merge(input int m, input int slot, input int unsigned address);
    write_slot(m, slot, 1'b1, 1'b1, address);
    unsure[m][slot] = 1'b0;
  endfunction

  function void soft_repair();
    foreach (store[m]) begin
      if (unrepairable[m]) continue;
      for (int slot = 0; slot < RepairSlots; slot++) begin
        if (store_slot(m, slot)) begin
          write_slot(m, slot, 1'b1, 1'b0, store_address(m, slot));
          unsure[m][slot] = 1'b0;
        end
      end
      store[m].slots = '0;
    end
  endfunction

  // node register STORE_REMOVE
  function void store_remove(input int m, input logic [RepairSlots-1:0] mask);
    abandon_deferred();
    if (mask[0]) {store[m].slots.row0_enable, store[m].slots.row0} = '0;
    if (mask[1]) {store[m].slots.row1_enable, store[m].slots.row1} = '0;
    if (mask[2]) {store[m].slots.column0_enable, store[m].slots.column0} = '0;
    if (mask[3]) {store[m].slots.column1_enable, store[m].slots.column1} = '0;
  endfunction

  // soft repair from command 4, refused like an APB action while a session is in progress
  function bit soft_repair_request();
    abandon_deferred();
    if (session_open) begin
      record_error(CMD_ERR_SESSION_BUSY);
      return 1'b0;
    end
    if (!mem_enable_bira) begin
      record_error(CMD_ERR_NO_BIRA);
      return 1'b0;
    end
    soft_repair();
    return 1'b1;
  endfunction

  function void write_slot(input int m, input int slot, input bit enable, input bit fused_bit,
                           input int unsigned address);
    case (slot)
      0: {repair[m].row0_enable, repair[m].row0} = {enable, 9'(address)};
      1: {repair[m].row1_enable, repair[m].row1} = {enable, 9'(address)};
      2: {repair[m].column0_enable, repair[m].column0} = {enable, 8'(address)};
      default: {repair[m].column1_enable, repair[m].column1} = {enable, 8'(address)};
    endcase
    fused[m][slot] = fused_bit;
  endfunction

  function bit slot_enabled(input int m, input int slot);
    case (slot)
      0: return repair[m].row0_enable;
      1: return repair[m].row1_enable;
      2: return repair[m].column0_enable;
      default: return repair[m].column1_enable;
    endcase
  endfunction

  function int unsigned slot_address(input int m, input int slot);
    case (slot)
      0: return repair[m].row0;
      1: return repair[m].row1;
      2: return repair[m].column0;
      default: return repair[m].column1;
    endcase
  endfunction

  function bit store_slot(input int m, input int slot);
    case (slot)
      0: return store[m].slots.row0_enable;
      1: return store[m].slots.row1_enable;
      2: return store[m].slots.column0_enable;
      default: return store[m].slots.column1_enable;
    endcase
  endfunction

  function int unsigned store_address(input int m, input int slot);
    case (slot)
      0: return store[m].slots.row0;
      1: return store[m].slots.row1;
      2: return store[m].slots.column0;
      default: return store[m].slots.column1;
    endcase
  endfunction

  // masks and words
  function logic [MemPerNode-1:0] pending_mask();
    logic [MemPerNode-1:0] mask = '0;
    foreach (store[m]) begin
      mask[m] = store[m].slots.row0_enable | store[m].slots.row1_enable |
          store[m].slots.column0_enable | store[m].slots.column1_enable;
    end
    return mem_enable_bira ? mask : '0;
  endfunction

  function logic [MemPerNode-1:0] unfused_mask();
    logic [MemPerNode-1:0] mask = '0;
    foreach (repair[m]) begin
      mask[m] = (repair[m].row0_enable && !fused[m][0]) || (repair[m].row1_enable && !fused[m][1]) ||
          (repair[m].column0_enable && !fused[m][2]) || (repair[m].column1_enable && !fused[m][3]);
    end
    return mask;
  endfunction

  function logic [MemPerNode-1:0] unsure_mask();
    logic [MemPerNode-1:0] mask = '0;
    foreach (unsure[m]) mask[m] = unsure[m] != '0;
    return mask;
  endfunction

  function logic [MemPerNode-1:0] repairable_mask();
    logic [MemPerNode-1:0] mask = '0;
    foreach (store[m]) mask[m] = store[m].repairable;
    return mem_enable_bira ? mask : '0;
  endfunction

  function logic [MemPerNode-1:0] flags();
    return mem_enable_bira ? unrepairable : '0;
  endfunction

  function logic [WordWidth-1:0] status_bits();
    enf_node_status_t status;
    status = '0;
    status.fail_log_overflow = log_overflow != 0;
    status.mbist_busy = busy;
    status.mbist_done = done;
    status.mbist_fail = fail;
    status.unrepairable = flags() != '0;
    status.repair_pending = pending_mask() != '0 || unfused_mask() != '0;
    return status;
  endfunction

  function bit uncertain(input longint latch);
    return in_session(latch) || latch < settle_until || indeterminate || stop_deferred;
  endfunction

  function logic [WordWidth-1:0] status_care(input longint latch);
    enf_node_status_t free;
    free = '0;
    free.unrepairable = flags_open();
    free.repair_pending = unsure_mask() != '0;
    if (uncertain(latch)) begin
      free.fail_log_overflow = 1'b1;
      free.mbist_busy = 1'b1;
      free.mbist_done = 1'b1;
      free.mbist_fail = 1'b1;
      free.unrepairable = 1'b1;
      free.repair_pending = 1'b1;
    end
    return ~free;
  endfunction

  function logic [WordWidth-1:0] slot_pair(
      input enf_repair_reg_t slots, input logic [3:0] fused_bits, input bit columns, input bit top);
    logic [WordWidth-1:0] word = '0;
    if (!columns) begin
      word[8:0] = slots.row0;
      word[9] = slots.row0_enable;
      word[10] = fused_bits[0];
      word[24:16] = slots.row1;
      word[25] = slots.row1_enable;
      word[26] = fused_bits[1];
    end else begin
      word[7:0] = slots.column0;
      word[9] = slots.column0_enable;
      word[10] = fused_bits[2];
      word[23:16] = slots.column1;
      word[25] = slots.column1_enable;
      word[26] = fused_bits[3];
    end
    word[31] = top;
    return word;
  endfunction

  // addresses of slots that are not enabled are not defined
  function logic [WordWidth-1:0] slot_care(input enf_repair_reg_t slots, input bit columns);
    logic [WordWidth-1:0] care = '1;
    if (!columns) begin
      if (!slots.row0_enable) care[8:0] = '0;
      if (!slots.row1_enable) care[24:16] = '0;
    end else begin
      if (!slots.column0_enable) care[7:0] = '0;
      if (!slots.column1_enable) care[23:16] = '0;
    end
    return care;
  endfunction

  function logic [WordWidth-1:0] log_word(input int entry, input bit second);
    if (entry >= log_entries.size()) return '0;
    return log_word_of(log_entries[entry], second);
  endfunction

  function logic [WordWidth-1:0] log_word_of(input enf_mem_log_entry_t item, input bit second);
    logic [WordWidth-1:0] word = '0;
    if (!second) begin
      word[8:0] = item.row;
      word[13:9] = item.memory;
      word[14] = item.column0_valid;
      word[15] = item.column1_valid;
      word[16] = item.multi;
      word[19:17] = item.element;
      word[21:20] = item.background;
      word[31] = 1'b1;
    end else begin
      word[7:0]   = item.column0;
      word[15:8]  = item.column1;
      word[27:16] = item.address;
    end
    return word;
  endfunction

  function logic [WordWidth-1:0] page_word(input int page, input int index);
    logic [WordWidth-1:0] word = '0;
    case (page)
      4: begin
        case (index)
          1: begin
            word[2:0] = 3'(lanes_requested);
            word[5:3] = 3'(lanes_granted);
            word[6] = busy;
            word[7] = done;
            word[8] = fail;
            word[12:9] = last_error;
            word[23:16] = 8'(error_count);
          end
          2: word = select;
          3: word = tested;
          4: word = failed;
          5: begin
            word[4:0]  = 5'(log_entries.size());
            word[15:8] = 8'(log_overflow);
          end
          6: word = setup;
          default: word = '0;
        endcase
      end
      5, 6: word = log_word((page - 5) * 8 + (index - 1) / 2, index % 2 == 0);
      7: begin
        case (index)
          1: word = repairable_mask();
          2: word = flags();
          3: word = pending_mask();
          4: word = unfused_mask();
          default: word = '0;
        endcase
      end
      8, 9, 10, 11: begin
        int m = 8 * (page - 8) + (index - 1) / 2;
        if (index <= 16) begin
          word = slot_pair(repair[m], fused[m], index % 2 == 0, index % 2 == 0 && flags() [m]);
        end
      end
      12, 13, 14, 15: begin
        int m = 8 * (page - 12) + (index - 1) / 2;
        if (mem_enable_bira && index <= 16) begin
          word = slot_pair(store[m].slots, '0, index % 2 == 0,
                           index % 2 == 0 ? flags() [m] : store[m].repairable);
        end
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function logic [WordWidth-1:0] page_care(input int page, input int index, input longint latch);
    bit unsure = uncertain(latch);
    case (page)
      4: begin
        if (index == 1) return unsure ? '0 : lanes_pending ? 32'hFFFF_FFC7 : '1;
        if (index == 5 || index == 3 || index == 4) return unsure ? '0 : '1;
        if (index == 2 || index == 6) return latch < settle_until ? '0 : '1;
        return '1;
      end
      5, 6: begin
        int entry = (page - 5) * 8 + (index - 1) / 2;
        if (unsure || log_unordered) return '0;
        if (index % 2 == 0 && entry < log_entries.size() && !log_entries[entry].column1_valid) begin
          return 32'hFFFF_00FF;
        end
        return '1;
      end
      7, 12, 13, 14, 15: begin
        int m;
        if (unsure || flags_open()) return '0;
        if (page == 7) return index == 4 ? ~unsure_mask() : '1;
        if (!mem_enable_bira) return '1;
        m = 8 * (page - 12) + (index - 1) / 2;
        return slot_care(store[m].slots, index % 2 == 0);
      end
      8, 9, 10, 11: begin
        int m = 8 * (page - 8) + (index - 1) / 2;
        logic [WordWidth-1:0] care = slot_care(repair[m], index % 2 == 0);
        if (unsure || flags_open()) care[31] = 1'b0;
        if (latch < settle_until || this.unsure[m] != '0) return '0;
        return care;
      end
      default: return '1;
    endcase
  endfunction
endclass

function automatic string enf_mem_slots_text(input enf_repair_reg_t slots);
  string text = "";
  if (slots.row0_enable) text = {text, $sformatf(" r0=%0d", slots.row0)};
  if (slots.row1_enable) text = {text, $sformatf(" r1=%0d", slots.row1)};
  if (slots.column0_enable) text = {text, $sformatf(" c0=%0d", slots.column0)};
  if (slots.column1_enable) text = {text, $sformatf(" c1=%0d", slots.column1)};
  return text;
endfunction

// calls from the world's node loop
class enf_mem_hooks;
  // returns 0 when an MBIST session makes the node ignore the packet's scan words
  static function bit node_word(input enf_model_world world, input int k, input longint latch,
                                input bit delivered);
    enf_mem_node mem = world.mem[k];
    logic [3:0] opcode = world.ring_header[31:28];
    mem.advance(latch);
    if (world.ring_kind == KIND_HEADER) begin
      mem.stream_ignored  = 1'b0;
      mem.capture_ignored = 1'b0;
      if (!delivered || !mem.in_session(latch)) return 1'b1;

      // without a scan configuration in force the scan path drops the packet without a report
      if (!world.config_valid[k]) return 1'b1;
      if (opcode == OP_STREAM) mem.stream_ignored = 1'b1;
      if (opcode == OP_CAPTURE) mem.capture_ignored = 1'b1;
      if (mem.stream_ignored || mem.capture_ignored) world.scan[k].stream_error = 1'b1;
      return !(mem.stream_ignored || mem.capture_ignored);
    end
    if (world.ring_kind == KIND_PAYLOAD && delivered) begin
      if ((opcode == OP_MBIST || opcode == OP_REPAIR) && world.ring_index >= 0 &&
          world.ring_index < 10) begin
        mem.words[world.ring_index] = world.ring_data;
      end

      // the chains are not shifted, so the held pattern stays. The ignored pattern does not
      // become the one that failed last, so a later segment of it appends again.
      if (mem.stream_ignored && world.ring_index == 0) begin
        if (world.ring_data[26]) world.scan[k].append_invalid(world.ring_data[11:0]);
        if (world.ring_data[27]) world.scan[k].append_invalid(world.ring_data[23:12]);
      end
    end
    if (world.ring_kind == KIND_TRAILER && (mem.stream_ignored || mem.capture_ignored)) begin
      mem.stream_ignored  = 1'b0;
      mem.capture_ignored = 1'b0;
      return 1'b0;
    end
    return !(mem.stream_ignored || mem.capture_ignored);
  endfunction

  // a pattern awaits further segments, or a capture sequence runs
  static function bit scan_busy(input enf_model_world world, input int k, input longint latch);
    enf_scan_node scan = world.scan[k];
    if (scan.active) return 1'b1;
    return scan.window_end >= 0 && latch >= scan.window_start && latch < scan.window_end;
  endfunction

  static function void commit(input enf_model_world world, input int k, input longint latch);
    enf_mem_node mem = world.mem[k];
    case (world.ring_header[31:28])
      OP_MBIST: begin
        mem.mbist(world.ctx.mem, latch, scan_busy(world, k, latch), $sformatf(
                  "%0d/%0d", world.ring_packet, k));
        world.ctx.log_setup($sformatf("mbist %0d", latch), latch, $sformatf(
                            "MBIST select %08h setup %08h", mem.words[0], mem.words[1]), k);
      end
      OP_REPAIR: begin
        int code = mem.action(latch, mem.words[0], 1'b0);
        world.ctx.log_setup($sformatf("repair %0d", latch), latch, $sformatf(
                            "REPAIR action %08h", mem.words[0]), k);
        if (code == REPAIR_CLEAR_RESULTS) clear_scan_results(world.scan[k]);
      end
      default: ;
    endcase
  endfunction

  static function void clear_scan_results(input enf_scan_node scan);
    scan.sticky = '0;
    foreach (scan.log_entries[i]) begin
      scan.log_entries[i] = '0;
      scan.log_tag[i] = 0;
      scan.log_shown[i] = 1'b0;
    end
    scan.log_used = 0;
    scan.overflow = 0;
    scan.invalid_list.delete();
    scan.invalid_count = 0;
    scan.unobserved_list.delete();
    scan.unobserved_count = 0;
    scan.capture_overrun = 1'b0;
    scan.overrun_unsure = 1'b0;
    scan.stream_error = 1'b0;
  endfunction
endclass

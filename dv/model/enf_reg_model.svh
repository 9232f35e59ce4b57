typedef enum int {
  REG_RO,
  REG_RW,
  REG_WO,
  REG_W1C
} enf_reg_access_e;

class enf_reg_field;
  string                name;
  logic [15:0]          offset;
  enf_reg_access_e      access;
  logic [WordWidth-1:0] reset;
  logic [WordWidth-1:0] mask;
endclass

// block register map and the node register map, with the values software must read
class enf_reg_model;
  int unsigned          node_count;
  bit                   enable_compare;
  bit                   enable_bira;
  bit                   enable_axis;
  enf_reg_field         block      [$];
  enf_reg_field         by_offset  [logic [15:0]];

  // software-visible values of the writable registers
  logic [WordWidth-1:0] value      [logic [15:0]];

  // block interrupts
  logic [4:0]           irq_status;

  // node registers
  logic [WordWidth-1:0] node_irq_status [MaxNodeCount];
  logic [WordWidth-1:0] node_irq_enable [MaxNodeCount];

  function new(input int unsigned node_count, input bit enable_compare, input bit enable_bira,
               input bit enable_axis);
    this.node_count = node_count;
    this.enable_compare = enable_compare;
    this.enable_bira = enable_bira;
    this.enable_axis = enable_axis;
    add("ID", 16'h000, REG_RO, id_value(), '1);
    add("CONTROL", 16'h004, REG_RW, 32'h0, 32'h0000_0007);
    add("RELEASE_TIME", 16'h008, REG_RW, 32'h10, 32'h0000_FFFF);
    add("STALL_LIMIT", 16'h00C, REG_RW, 32'h400, 32'h0000_FFFF);
    add("OWNER", 16'h010, REG_RO, 32'h0, 32'h0000_0003);
    add("ERRORS0", 16'h014, REG_RO, 32'h0, '1);
    add("ERRORS1", 16'h018, REG_RO, 32'h0, '1);
    add("ERRORS2", 16'h01C, REG_RO, 32'h0, 32'h0000_FFFF);
    add("LAST_ERROR", 16'h020, REG_RO, 32'h0, 32'h0000_000F);
    add("LAST_ERROR_HEADER", 16'h024, REG_RO, 32'h0, '1);
    add("ERROR_CLEAR", 16'h028, REG_WO, 32'h0, 32'h0000_0001);
    add("NODE_ENABLE0", 16'h030, REG_RW, node_mask(0), node_mask(0));
    add("NODE_ENABLE1", 16'h034, REG_RW, node_mask(1), node_mask(1));
    add("NODE_IRQ0", 16'h038, REG_RO, 32'h0, node_mask(0));
    add("NODE_IRQ1", 16'h03C, REG_RO, 32'h0, node_mask(1));
    add("IRQ_STATUS", 16'h040, REG_W1C, 32'h0, 32'h0000_001F);
    add("IRQ_ENABLE", 16'h044, REG_RW, 32'h0, 32'h0000_001F);
    add("BIST_CAP", 16'h050, REG_RW, 32'h8, 32'h0000_01FF);
    add("BIST_STATUS", 16'h054, REG_RO, 32'h0, 32'h00FF_FFFF);
    add("COMMAND", 16'h060, REG_WO, 32'h0, 32'h0000_000F);
    add("COMMAND_ERRORS", 16'h064, REG_RO, 32'h0, '1);
    add("FUSE_STATUS", 16'h070, REG_RO, 32'h0, 32'h01FF_FFFF);
    add("FUSE_PULSE", 16'h074, REG_RW, 32'hF00, 32'h0000_FFFF);
    add("FUSE_LOAD_CYCLES", 16'h078, REG_RO, 32'h0, 32'h0000_FFFF);
    add("ANALYZE0", 16'h080, REG_RO, 32'h0, 32'h7FFF_FFFF);
    add("ANALYZE1", 16'h084, REG_RO, 32'h0, 32'h0003_FFFF);
    add("ANALYZE2", 16'h088, REG_RO, 32'h0, 32'h01FF_01FF);
    add("NODE_PAGE", 16'h090, REG_RW, 32'h0, 32'h0000_000F);
    reset();
  endfunction

  function void add(input string name, input logic [15:0] offset, input enf_reg_access_e access,
                    input logic [WordWidth-1:0] reset_value, input logic [WordWidth-1:0] mask);
    enf_reg_field field = new();
    field.name = name;
    field.offset = offset;
    field.access = access;
    field.reset = reset_value;
    field.mask = mask;
    block.push_back(field);
    by_offset[offset] = field;
  endfunction

  function logic [WordWidth-1:0] id_value();
    logic [WordWidth-1:0] word = '0;
    word[7:0] = 8'(node_count);
    word[8] = enable_compare;
    word[9] = enable_bira;
    word[10] = enable_axis;
    word[31:16] = 16'h454E;
    return word;
  endfunction

  // enables and interrupt lines exist only for the nodes of the build
  function logic [WordWidth-1:0] node_mask(input int unsigned half);
    logic [WordWidth-1:0] mask = '0;
    for (int unsigned i = 0; i < 32; i++) mask[i] = half * 32 + i < node_count;
    return mask;
  endfunction

  function void reset();
    value.delete();
    foreach (block[i]) value[block[i].offset] = block[i].reset;
    irq_status = '0;
    foreach (node_irq_status[k]) node_irq_status[k] = '0;
    foreach (node_irq_enable[k]) node_irq_enable[k] = '0;
  endfunction

  function bit listed(input logic [15:0] offset);
    return !offset[15] && by_offset.exists({offset[15:2], 2'b00});
  endfunction

  function enf_reg_field field(input logic [15:0] offset);
    return by_offset[{offset[15:2], 2'b00}];
  endfunction

  // what a block write leaves behind in a read/write register
  function void block_write(input logic [15:0] offset, input logic [WordWidth-1:0] data);
    enf_reg_field target;
    if (!listed(offset)) return;
    target = field(offset);
    case (target.access)
      REG_RW: value[target.offset] = data & target.mask;
      REG_W1C: if (target.offset == 16'h040) irq_status &= ~data[4:0];
      default: ;
    endcase
  endfunction

  // read of a register whose value the register block holds itself
  function bit block_static(input logic [15:0] offset, output logic [WordWidth-1:0] data);
    enf_reg_field target;
    data = '0;
    if (!listed(offset)) return 1'b1;
    target = field(offset);
    case (target.access)
      REG_RW: data = value[target.offset];
      REG_WO: data = '0;
      default: begin
        if (target.offset == 16'h000) data = id_value();
        else return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  // node register map: on (always-on), part (partition), 0 when unmapped
  typedef enum int {
    NODE_UNMAPPED,
    NODE_ON,
    NODE_PART
  } enf_node_reg_part_e;

  static function enf_node_reg_part_e node_part(input int unsigned register);
    if (register <= 5) return NODE_ON;
    if (register >= 8 && register <= 13) return NODE_PART;
    if (register >= 16 && register <= 31) return NODE_PART;
    if (register >= 64 && register <= 127) return NODE_ON;
    return NODE_UNMAPPED;
  endfunction

  static function bit node_writable(input int unsigned register);
    return register == 3 || (register >= 8 && register <= 10);
  endfunction

  static function bit node_write_only(input int unsigned register);
    return register == 5 || (register >= 11 && register <= 13);
  endfunction

  // error bit of a node-window access
  function bit node_error(input int unsigned node, input int unsigned register, input bit powered);
    enf_node_reg_part_e part = node_part(register);
    if (node >= node_count) return 1'b1;
    if (part == NODE_UNMAPPED) return 1'b1;
    if (part == NODE_PART && !powered) return 1'b1;
    return 1'b0;
  endfunction
endclass

// Test scheduler, BIST idle event and node interrupt status, as one candidate world holds them.
// The model learns that a session ended only when the test has seen it end, so a grant that
// follows a release comes later here than in the block. A grant whose choice could depend on
// that delay leaves the pointer unknown until a grant with one candidate sets it again.
class enf_irq_model;
  int unsigned node_count;

  // scheduler
  int unsigned request[MaxNodeCount];
  longint      request_cycle[MaxNodeCount];
  longint      session_cycles[MaxNodeCount];
  int unsigned grant[MaxNodeCount];
  longint      grant_cycle[MaxNodeCount];
  bit          grant_exact[MaxNodeCount];
  int unsigned grant_lanes[MaxNodeCount];
  longint      release_at[MaxNodeCount];
  longint      lengths[MaxNodeCount][$];
  bit          late;
  bit          unsure;
  longint      release_min[MaxNodeCount];
  int unsigned pointer;
  bit          pointer_known;
  longint      sched_cycle;
  longint      unblock_min;
  bit          held;
  bit          bist_idle;

  // repair commands that hold the grants, and the last grant to fall before one starts
  enf_command_timing commands;
  longint      last_release;
  bit          last_release_exact;

  // lanes of grants that fell in this cycle, which another node can hold one cycle later
  longint      freed_cycle;
  int unsigned freed_lanes;

  // node interrupts
  logic [8:0]  node_status[MaxNodeCount];
  logic [8:0]  node_level[MaxNodeCount];
  logic [8:0]  node_open[MaxNodeCount];
  int unsigned node_errors[MaxNodeCount];

  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;

  function new(input int unsigned node_count);
    this.node_count = node_count;
    reset(0);
  endfunction

  function void reset(input longint cycle);
    foreach (request[k]) begin
      request[k] = 0;
      request_cycle[k] = 0;
      session_cycles[k] = 0;
      grant[k] = 0;
      grant_cycle[k] = 0;
      grant_exact[k] = 1'b0;
      grant_lanes[k] = 0;
      release_at[k] = Never;
      lengths[k].delete();
      release_min[k] = 0;
      node_status[k] = '0;
      node_level[k] = '0;
      node_open[k] = '0;
      node_errors[k] = 0;
    end
    pointer = 0;
    pointer_known = 1'b1;
    late = 1'b0;
    unsure = 1'b0;
    sched_cycle = cycle;
    unblock_min = Never;
    held = 1'b0;
    bist_idle = 1'b0;
    last_release = cycle;
    last_release_exact = 1'b1;
    freed_cycle = -1;
    freed_lanes = 0;
  endfunction

  function enf_irq_model copy();
    enf_irq_model other = new(node_count);
    other.request = request;
    other.request_cycle = request_cycle;
    other.session_cycles = session_cycles;
    other.grant = grant;
    other.grant_cycle = grant_cycle;
    other.grant_exact = grant_exact;
    other.grant_lanes = grant_lanes;
    other.release_at = release_at;
    other.lengths = lengths;
    other.unsure = unsure;
    other.release_min = release_min;
    other.pointer = pointer;
    other.pointer_known = pointer_known;
    other.sched_cycle = sched_cycle;
    other.unblock_min = unblock_min;
    other.held = held;
    other.bist_idle = bist_idle;
    other.commands = commands;
    other.last_release = last_release;
    other.last_release_exact = last_release_exact;
    other.freed_cycle = freed_cycle;
    other.freed_lanes = freed_lanes;
    other.node_status = node_status;
    other.node_level = node_level;
    other.node_open = node_open;
    other.node_errors = node_errors;
    return other;
  endfunction

  function int unsigned lanes_in_use();
    int unsigned total = 0;
    for (int unsigned k = 0; k < node_count; k++) total += grant[k];
    return total;
  endfunction

  function int unsigned sessions();
    int unsigned total = 0;
    for (int unsigned k = 0; k < node_count; k++) total += grant[k] != 0;
    return total;
  endfunction

  // a node requests without a grant in the cycle that the scheduler has reached
  function bit waiting();
    for (int unsigned k = 0; k < node_count; k++) begin
      if (request[k] != 0 && grant[k] == 0 && request_cycle[k] <= sched_cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  // a request raised in cycle c can hold its grant from cycle c+1
  function bit candidate(input int unsigned k, input longint cycle);
    return request[k] != 0 && grant[k] == 0 && request_cycle[k] < cycle;
  endfunction

  // request of an accepted session with memories, raised two cycles after its trailer
  function void request_session(input int unsigned k, input longint cycle, input int unsigned lanes,
                                input longint length, input longint memory_lengths[$]);
    request[k] = lanes;
    request_cycle[k] = cycle;
    session_cycles[k] = length;
    lengths[k] = memory_lengths;
    release_at[k] = Never;
    grant[k] = 0;
  endfunction

  // The grant of a session whose grant cycle is known falls on its own. The lanes start two
  // cycles after the grant, the request falls two cycles after the last done pulse, and the
  // grant one cycle later.
  function longint predicted_release(input int unsigned k, input longint cycle,
                                     input int unsigned lanes);
    enf_lane_plan plan = new();
    int unsigned memories[$];
    foreach (lengths[k][i]) memories.push_back(i);
    plan.build(lanes, memories, lengths[k]);
    return cycle + 2 + plan.last_done + 3;
  endfunction

  // the session of the last request has held a grant, which may have fallen since
  function bit was_granted(input int unsigned k);
    return grant[k] != 0 || (grant_lanes[k] != 0 && grant_cycle[k] > request_cycle[k]);
  endfunction

  // the request falls because the session ended or stopped
  function void release_session(input int unsigned k);
    bit granted = grant[k] != 0;
    bit any = 1'b0;
    if (granted) release_noted(k);
    request[k] = 0;
    grant[k] = 0;
    release_at[k] = Never;
    if (granted && sessions() == 0) bist_idle = 1'b1;
    for (int unsigned n = 0; n < node_count; n++) any |= request[n] != 0;
    if (!any) unsure = 1'b0;
  endfunction

  // A grant that falls at its predicted cycle gives the last grant cycle exactly. One that the
  // model learns late fell at or before the cycle that the scheduler has reached.
  function void release_noted(input int unsigned k);
    if (release_at[k] != Never) begin
      if (freed_cycle != release_at[k]) freed_lanes = 0;
      freed_cycle = release_at[k];
      freed_lanes += grant[k];
      if (!last_release_exact || release_at[k] > last_release) last_release = release_at[k];
      last_release_exact = 1'b1;
    end else begin
      last_release = sched_cycle;
      last_release_exact = 1'b0;
    end
  endfunction

  function int unsigned lanes_freed(input longint cycle);
    return freed_cycle == cycle ? freed_lanes : 0;
  endfunction

  function bit command_hold(input longint cycle, input longint hold_until);
    return commands != null ? commands.held(cycle) : cycle < hold_until;
  endfunction

  // A grant held from a cycle was given in the cycle before, under the hold of that cycle, so a
  // grant given in the arrival cycle of a command still appears.
  function bit grant_held_back(input longint cycle, input longint hold_until);
    return commands != null ? commands.held(cycle - 1) : cycle < hold_until;
  endfunction

  function longint command_hold_change(input longint cycle, input longint hold_until);
    return commands != null ? commands.hold_change(cycle - 1) + 1 : hold_until;
  endfunction

  // grants that fall on their own by this cycle
  function void release_due(input longint cycle);
    for (int unsigned k = 0; k < node_count; k++) begin
      if (grant[k] != 0 && release_at[k] <= cycle) release_session(k);
    end
  endfunction

  // The grant of this cycle: returns 1 with a grant, else the next cycle in which a grant can
  // come. The block decides it in the cycle before, with the cap and the lanes in use of that
  // cycle, so a grant that is 0 from cycle c frees its lanes for a grant in cycle c+1.
  function bit decide(input longint cycle, input enf_mem_context mem, input longint hold_until,
                      output longint next_change);
    int unsigned limit = mem.cap_at(cycle - 1);
    int unsigned chosen = 0;
    int unsigned count = 0;
    int unsigned lanes;
    longint latest = 0;
    bit found = 1'b0;
    release_due(cycle - 1);
    next_change = Never;
    for (int unsigned k = 0; k < node_count; k++) begin
      if (grant[k] != 0 && release_at[k] + 1 < next_change) next_change = release_at[k] + 1;
    end
    for (int unsigned step = 0; step < node_count; step++) begin
      int unsigned k = (pointer + step) % node_count;
      if (candidate(k, cycle)) begin
        if (!found) chosen = k;
        found = 1'b1;
        count++;
        if (request_cycle[k] > latest) latest = request_cycle[k];
      end else if (request[k] != 0 && grant[k] == 0 && request_cycle[k] + 1 < next_change) begin
        next_change = request_cycle[k] + 1;
      end
    end
    held = grant_held_back(cycle, hold_until);
    if (!found) begin
      release_due(cycle);
      return 1'b0;
    end
    lanes = request[chosen] < limit ? request[chosen] : limit;
    if (held || lanes_in_use() + lanes_freed(cycle) + lanes > limit) begin
      // the block may leave this state at the earliest release of a grant
      longint earliest = held ? cycle : Never;
      if (held) unsure = 1'b1;
      for (int unsigned k = 0; k < node_count; k++) begin
        if (grant[k] != 0 && release_at[k] == Never && release_min[k] < earliest) begin
          earliest = release_min[k];
        end
      end
      if (earliest < unblock_min) unblock_min = earliest;
      if (freed_cycle == cycle && cycle + 1 < next_change) next_change = cycle + 1;
      if (held && command_hold_change(cycle, hold_until) < next_change) begin
        next_change = command_hold_change(cycle, hold_until);
      end
      release_due(cycle);
      return 1'b0;
    end
    if (count == 1) pointer_known = 1'b1;
    else if (latest >= unblock_min) pointer_known = 1'b0;

    // the cycle of a grant is known while no earlier grant can have fallen unseen
    grant_cycle[chosen] = cycle;
    grant_exact[chosen] = !late && !unsure && pointer_known && cycle < release_bound();
    grant[chosen] = lanes;
    grant_lanes[chosen] = lanes;
    release_min[chosen] = request_cycle[chosen] + 1 + session_cycles[chosen];
    if (grant_exact[chosen]) begin
      release_at[chosen]  = predicted_release(chosen, cycle, lanes);
      release_min[chosen] = release_at[chosen];
    end
    pointer = (chosen + 1) % node_count;
    unblock_min = Never;
    release_due(cycle);
    return 1'b1;
  endfunction

  // one grant a cycle, to the first requesting node at or after the pointer
  function void advance(input longint horizon, input enf_mem_context mem,
                        input longint hold_until);
    longint cycle = sched_cycle + 1;
    while (cycle <= horizon) begin
      longint next_change;
      if (decide(cycle, mem, hold_until, next_change)) cycle++;
      else cycle = next_change;
    end
    release_due(horizon);
    if (horizon > sched_cycle) sched_cycle = horizon;
    held = command_hold(horizon, hold_until);
  endfunction

  // Grants that follow a release that the model learns late, given one after another as the
  // block gives them one a cycle, before any later request is seen.
  function void regrant(input enf_mem_context mem, input longint hold_until);
    longint next_change;
    release_due(sched_cycle);
    late = 1'b1;
    while (decide(sched_cycle + 1, mem, hold_until, next_change)) ;
    late = 1'b0;
    held = command_hold(sched_cycle, hold_until);
  endfunction

  // earliest cycle in which a grant that the model holds may already have fallen in the block
  function longint release_bound();
    longint earliest = Never;
    for (int unsigned k = 0; k < node_count; k++) begin
      if (grant[k] != 0 && release_at[k] == Never && release_min[k] < earliest) begin
        earliest = release_min[k];
      end
    end
    return earliest;
  endfunction

  // The word is exact where the caller knows that no grant can have fallen yet. Otherwise the
  // fields of a session in flight follow the engines' timing, which the model does not follow,
  // so they are compared only with no request outstanding.
  function void bist_status(output logic [WordWidth-1:0] word, output logic [WordWidth-1:0] care,
                            input bit exact = 1'b0);
    bit outstanding = 1'b0;
    for (int unsigned k = 0; k < node_count; k++) outstanding |= request[k] != 0;
    word = '0;
    word[8:0] = 9'(lanes_in_use());
    word[15:9] = 7'(sessions());
    word[16] = waiting();
    word[17] = held;
    word[23:18] = 6'(pointer);
    care = 32'hFFFF_FFFF;
    if (exact) return;
    if (outstanding) care[17:0] = '0;
    if (held) care[17] = 1'b0;
    if (!pointer_known || waiting()) care[23:18] = '0;
  endfunction

  // Flags in bit order of the node interrupts. The model's flags are final, but a flag that
  // settles in the block after the model leaves its status bit open horizon it rises.
  function void sample(input int unsigned k, input logic [8:0] flags, input logic [8:0] known,
                       input int unsigned errors);
    node_status[k] |= flags & ~node_level[k];
    if (errors > node_errors[k]) node_status[k][7] = 1'b1;
    node_errors[k] = errors;
    node_level[k] = flags;
    node_open[k] = ~known & ~node_status[k];
  endfunction

  function void node_clear(input int unsigned k, input logic [8:0] mask);
    node_status[k] &= ~mask;
  endfunction
endclass

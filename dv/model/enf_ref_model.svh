localparam int EgressCredits = 96;

typedef struct {
  longint sampled;
  int node;
  bit is_power;
  bit value;
} enf_node_event_t;

typedef struct {
  longint cycle;
  bit valid;
  logic [WordWidth-1:0] data;
  longint packet;
  int index;
  int kind;
  int owner;
  logic [WordWidth-1:0] care;
} enf_expect_t;

// words at the ingress in one cycle: the test port, and a word that another port transferred
typedef struct {
  bit                   tp_valid;
  logic [WordWidth-1:0] tp_data;
  bit                   other_valid;
  logic [WordWidth-1:0] other_data;
  bit                   other_last;
  enf_source_e          other_source;
  bit                   axis_offered;
  bit                   tap_close;
  bit                   tap_stale;

  // what the ports offered, for the model's own grant
  logic [WordWidth-1:0] axis_data;
  bit                   axis_last;
  bit                   tap_may;
  bit                   tap_must;
  bit                   tap_free;
  bit                   tap_header;
  bit                   axis_header;
  bit                   credit_returned;
} enf_model_input_t;

typedef struct {
  logic [WordWidth-1:0] data;
  logic [WordWidth-1:0] care;
  longint               packet;
  int                   kind;
} enf_axis_expect_t;

// a node-window write that its node answered without the error bit
typedef struct {
  int                   node;
  int unsigned          register;
  logic [WordWidth-1:0] data;
} enf_node_write_t;

typedef enum int {
  FORK_NONE,
  FORK_AVAIL,
  FORK_LAST_ERROR
} enf_fork_kind_e;

// a register setting that takes effect at an edge
typedef struct {
  longint edge_number;
  bit     is_lock;
  bit     lock_valid;
  logic [1:0] lock_owner;
  int unsigned release_time;
} enf_setting_t;

// A pushed TAP word: the edges at which it can first transfer into the ingress, and for a word
// still in the FIFO at a TCK reset the last abort cycle of that reset. The word itself and the
// time of its Update-DR let the model take a word that the ingress discards.
typedef struct {
  longint               earliest;
  longint               latest;
  longint               cut_by;
  logic [WordWidth-1:0] data;
  bit                   last;
  longint               update_time;
} enf_tap_window_t;

// The testbench side of the TAP bridge words: the words that node 0 showed for a cycle are handed
// in before the model takes that cycle, and the words that the model takes as discarded or loses
// to a TCK reset are handed back.
virtual class enf_tap_host_link;
  pure virtual function void before_cycle(input longint cycle);
  pure virtual function void tap_discarded(input longint cycle, input longint early,
                                           input enf_tap_window_t window);
  pure virtual function void tap_lost(input enf_tap_window_t window);
endclass

// The cycles in which the abort of a TCK reset can act at the ingress. The pulse comes in cycle
// e+1, so it acts on the words sampled at edge e+2.
typedef struct {
  longint earliest;
  longint latest;
  bit     assigned;
} enf_tap_abort_t;

typedef struct {
  enf_fork_kind_e kind;
  int event_id;
  longint latch_edge;
  int node;
} enf_fork_t;

typedef enum int {
  NODE_IDLE,
  NODE_DELIVERED,
  NODE_NOT_MATCHED,
  NODE_IGNORING
} enf_node_packet_e;

class enf_id_list;
  int ids[$];
endclass

class enf_packet_record;
  longint header_cycle;
  longint last_cycle;
  logic [WordWidth-1:0] header;
  int error;
  int case_id;
  string case_name;
endclass

class enf_setup_entry;
  longint cycle;
  string text;
  logic [MaxNodeCount-1:0] nodes;
  bit head;
  bit node_event;
endclass

class enf_model_context;
  int unsigned node_count;
  bit enable_axis;
  bit enable_compare;
  int unsigned release_time;
  int unsigned stall_limit;
  logic [WordWidth-1:0] fuse_status;
  logic [WordWidth-1:0] sched_status;
  logic [MaxNodeCount-1:0] power_init;
  logic [MaxNodeCount-1:0] enable_init;

  // fuse status is open until the commands that change it are known to have finished
  enf_fuse_model fuse;
  longint fuse_open_until;
  bit lock_valid;
  logic [1:0] lock_owner;
  longint error_clears[$];
  enf_setting_t settings[$];

  enf_node_event_t events[$];
  enf_id_list node_events[];

  // node-window writes by the cycle in which they enter the control ring
  enf_node_write_t node_writes[longint][$];

  enf_packet_record records[longint];
  enf_setup_entry setup[$];
  int setup_index[string];
  longint case_cycle[$];
  int case_ids[$];
  string case_names[$];
  bit trace;
  enf_scan_context scan;
  enf_mem_context mem;

  function new(input int unsigned node_count, input bit enable_axis, input bit enable_compare);
    this.node_count = node_count;
    this.enable_axis = enable_axis;
    this.enable_compare = enable_compare;
    release_time = ReleaseTimeReset;
    stall_limit = StallLimitReset;
    fuse_status = '0;
    sched_status = '0;
    power_init = '1;
    enable_init = '1;
    node_events = new[node_count];
    foreach (node_events[k]) node_events[k] = new();
    trace = $test$plusargs("enf_model_trace");
    scan = new(node_count);
    mem = new(node_count);
    fuse_open_until = 0;
    lock_valid = 1'b0;
    lock_owner = '0;
  endfunction

  function void clear_events();
    events.delete();
    foreach (node_events[k]) node_events[k].ids.delete();
  endfunction

  function void add_event(input longint latch, input int node, input bit is_power, input bit value);
    enf_node_event_t node_event;
    node_event.sampled = latch;
    node_event.node = node;
    node_event.is_power = is_power;
    node_event.value = value;
    events.push_back(node_event);
    node_events[node].ids.push_back(events.size() - 1);
  endfunction

  function void mark_case(input longint cycle, input int case_id, input string name);
    case_cycle.push_back(cycle);
    case_ids.push_back(case_id);
    case_names.push_back(name);
  endfunction

  function void note_header(input longint cycle, input logic [WordWidth-1:0] header,
                            input int error);
    enf_packet_record record;
    if (trace && !records.exists(cycle)) begin
      $display("model: header %08h at cycle %0d, %s", header, cycle, error_name(error));
    end
    if (records.exists(cycle)) begin
      record = records[cycle];
    end else begin
      record = new();
      records[cycle] = record;
    end
    record.header_cycle = cycle;
    record.last_cycle = cycle;
    record.header = header;
    record.error = error;
    record.case_id = -1;
    record.case_name = "";
    for (int i = case_cycle.size() - 1; i >= 0; i--) begin
      if (case_cycle[i] <= cycle) begin
        record.case_id   = case_ids[i];
        record.case_name = case_names[i];
        break;
      end
    end
  endfunction

  function void note_end(input longint header_cycle, input longint cycle, input int error);
    if (!records.exists(header_cycle)) return;
    if (trace && error != ERR_NONE && records[header_cycle].error == ERR_NONE) begin
      $display("model: packet at cycle %0d ends at cycle %0d, %s", header_cycle, cycle, error_name(
               error));
    end
    records[header_cycle].last_cycle = cycle;
    if (error != ERR_NONE) records[header_cycle].error = error;
  endfunction

  // Commands from CTRL packets enter the fuse model's queue. Every candidate world passes the
  // same trailer, so the queue takes each packet's command once.
  logic [WordWidth-1:0] packet_commands[$];
  longint last_command_cycle = -1;

  // An analyze reads about 130 node registers per node at one access every other cycle, and a
  // burn with nothing to program adds little, so this bounds every command that needs no pulse.
  function longint command_bound();
    return longint'(300 * node_count + 6000);
  endfunction

  function void ctrl_command(input longint cycle, input logic [WordWidth-1:0] word);
    if (cycle == last_command_cycle) return;
    last_command_cycle = cycle;
    if (word[31:4] != '0 || word[3:0] > 4'd5) begin
      fuse.undefined_command();
      log_setup($sformatf("undefined %0d", cycle), cycle, $sformatf("undefined CTRL command %08h", word), -1);
      return;
    end
    if (word[3:0] == 4'd0) return;
    // the command reaches the queue in the cycle after the edge that sampled the trailer
    packet_commands.push_back(word);
    repair_command_arrive(cycle + 1, int'(word[3:0]), "CTRL");
  endfunction

  // COMMAND writes act in the cycle of the edge that completes them, after a CTRL command of
  // the same cycle. Code 5 clears the ingress errors and is not queued.
  function void command_write(input longint cycle, input logic [WordWidth-1:0] data);
    int unsigned code = int'(data[3:0]);
    if (fuse == null || code == 0 || code == CTRL_CLEAR_ERRORS) return;
    if (code > CTRL_CLEAR_ERRORS) begin
      fuse.undefined_command();
      log_setup($sformatf("undefined write %0d", cycle), cycle, $sformatf("undefined COMMAND %0d", code), -1);
      return;
    end
    repair_command_arrive(cycle, code, "COMMAND");
  endfunction

  // The fuse status and the repair state stay open until every command has finished, which the
  // model bounds and the test narrows when it sees the queue empty.
  function void repair_command_arrive(input longint cycle, input int unsigned code,
                                      input string source);
    longint last;
    if (!fuse.command_arrive(cycle, code)) begin
      log_setup($sformatf("overflow %0d %s", cycle, source), cycle, $sformatf("%s command %0d dropped, queue full", source, code), -1);
      return;
    end
    last = fuse.timing.hold_end();
    if (last < cycle + command_bound()) last = cycle + command_bound();
    if (last > fuse_open_until) fuse_open_until = last;
    log_setup($sformatf("command %0d %s", cycle, source), cycle, $sformatf("%s command %0d", source, code), -1);
  endfunction

  // whether the hold of the grants for a repair command is known in a cycle
  function bit command_hold_known(input longint cycle);
    return fuse == null ? cycle >= fuse_open_until : fuse.timing.hold_sure(cycle);
  endfunction

  // commands that waited out a session that has now ended
  function void session_closed();
    if (fuse == null) return;
    void'(fuse.start_ready());
    fuse.plan_commands();
  endfunction

  // entries are shared by every candidate world, so a repeated key only widens the node set
  function void log_setup(input string key, input longint cycle, input string text, input int node,
                          input bit node_event = 1'b0);
    enf_setup_entry entry;
    if (setup_index.exists(key)) begin
      entry = setup[setup_index[key]];
    end else begin
      entry = new();
      entry.cycle = cycle;
      entry.text = text;
      entry.nodes = '0;
      entry.head = 1'b0;
      entry.node_event = node_event;
      setup_index[key] = setup.size();
      setup.push_back(entry);
    end
    if (node < 0) entry.head = 1'b1;
    else entry.nodes[node] = 1'b1;
  endfunction
endclass

class enf_model_world;
  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;
  enf_model_context ctx;
  int unsigned node_count;

  // node partition state
  logic [WordWidth-1:0] cfg_slice[];
  logic [WordWidth-1:0] cfg_chain[];
  logic [WordWidth-1:0] cfg_capture[];
  bit config_valid[];
  bit config_error[];
  logic [WordWidth-1:0] cfg_stage[][3];
  longint cfg_commit_latch[];

  // node packet tracking
  enf_node_packet_e node_packet[];
  longint node_time[];
  longint lost_clear[];

  // choices taken inside the specification's freedom windows
  longint avail_low[int];
  longint avail_high[int];

  // ingress
  bit in_packet;
  bit discarding;
  logic [WordWidth-1:0] header;
  int unsigned remaining;
  int unsigned payload_index;
  int unsigned crc;
  int unsigned idle_count;
  longint header_cycle;
  logic [WordWidth-1:0] page_select;
  logic [WordWidth-1:0] first_words[3];
  enf_owner_e owner;
  enf_source_e port_source;
  enf_source_e discard_source;
  int unsigned release_count;
  logic [CounterWidth-1:0] header_errors;
  logic [CounterWidth-1:0] crc_errors;
  logic [CounterWidth-1:0] truncations;
  logic [CounterWidth-1:0] ownership_errors;
  logic [CounterWidth-1:0] framing_errors;
  logic [3:0] last_code;
  logic [WordWidth-1:0] last_header;
  longint error_total;

  // egress credits, an AXI4-Stream grant whose word is due at the next edge, and the port
  // decision of the cycle against the transfers the design made
  int credits;
  bit axis_waits;
  string port_mismatch;

  // ring word between the ingress and the nodes
  int stage;
  bit ring_valid;
  enf_kind_e ring_kind;
  bit ring_ok;
  logic [WordWidth-1:0] ring_data;
  logic [WordWidth-1:0] ring_header;
  int ring_index;
  longint ring_packet;
  int ring_owner;
  enf_source_e ring_source;
  bit ring_made;
  bit stall_trailer_waits;
  bit deferred_trailer;

  // cases of the cycle that the ownership rules decided
  bit refused_word;
  bit discard_held;
  bit frame_order;

  // The specification does not order the last error of a test-port word dropped at the edge of
  // another error, so the world splits and keeps the other error as the alternative.
  bit last_error_open;
  logic [3:0] other_code;
  logic [WordWidth-1:0] other_header;

  // abort cycle of the last TCK reset in this world, and what it decided
  longint tap_abort;
  int tap_abort_id;
  longint abort_done;
  bit abort_acted;
  bit abort_closed;
  bit abort_cut;
  bit abort_grant;

  // egress
  bit egress_return;
  int unsigned egress_crc;
  enf_source_e egress_source;
  enf_axis_expect_t axis_expected[$];

  // scan hosts, and bits of the ring word that the model cannot know
  enf_scan_node scan[];
  enf_mem_node mem[];
  logic [WordWidth-1:0] ring_care;

  // test scheduler and interrupt sources
  enf_irq_model irq;
  bit egress_exact;

  enf_expect_t expected[$];
  string choices;
  longint fill_cycle;

  function new(input enf_model_context ctx);
    this.ctx = ctx;
    node_count = ctx.node_count;
    cfg_slice = new[node_count];
    cfg_chain = new[node_count];
    cfg_capture = new[node_count];
    config_valid = new[node_count];
    config_error = new[node_count];
    cfg_stage = new[node_count];
    cfg_commit_latch = new[node_count];
    node_packet = new[node_count];
    node_time = new[node_count];
    lost_clear = new[node_count];
    scan = new[node_count];
    foreach (scan[k]) scan[k] = new(k);
    mem = new[node_count];
    foreach (mem[k]) mem[k] = new(k);
    irq = new(node_count);
    if (ctx.fuse != null) irq.commands = ctx.fuse.timing;
    reset_state(0);
  endfunction

  function void reset_state(input longint cycle);
    for (int k = 0; k < int'(node_count); k++) begin
      mem[k].reset_core();
      reset_partition(k);
      node_packet[k] = NODE_IDLE;
      node_time[k]   = cycle;
      lost_clear[k]  = cycle;
    end
    irq.reset(cycle);
    avail_low.delete();
    avail_high.delete();
    in_packet = 1'b0;
    discarding = 1'b0;
    tap_abort = Never;
    tap_abort_id = 0;
    abort_done = -1;
    last_error_open = 1'b0;
    other_code = '0;
    other_header = '0;
    header = '0;
    remaining = 0;
    payload_index = 0;
    crc = 0;
    idle_count = 0;
    header_cycle = -1;
    page_select = '0;
    first_words = '{default: '0};
    owner = OWNER_NONE;
    port_source = SRC_TEST_PORT;
    discard_source = SRC_TEST_PORT;
    release_count = 0;
    header_errors = '0;
    crc_errors = '0;
    truncations = '0;
    ownership_errors = '0;
    framing_errors = '0;
    last_code = '0;
    last_header = '0;
    error_total = 0;
    credits = EgressCredits;
    axis_waits = 1'b0;
    port_mismatch = "";
    stage = 0;
    ring_valid = 1'b0;
    ring_made = 1'b0;
    stall_trailer_waits = 1'b0;
    deferred_trailer = 1'b0;
    egress_return = 1'b0;
    egress_crc = 0;
    egress_source = SRC_TEST_PORT;
    ring_source = SRC_TEST_PORT;
    expected.delete();
    axis_expected.delete();
  endfunction

  function void reset_partition(input int k);
    cfg_slice[k] = '0;
    cfg_chain[k] = '0;
    cfg_capture[k] = '0;
    config_valid[k] = 1'b0;
    config_error[k] = 1'b0;
    cfg_stage[k] = '{default: '0};
    cfg_commit_latch[k] = -1;
    scan[k].reset_partition();
    mem[k].reset_partition();
  endfunction

  function enf_model_world clone();
    enf_model_world other = new(ctx);
    other.cfg_slice = cfg_slice;
    other.cfg_chain = cfg_chain;
    other.cfg_capture = cfg_capture;
    other.config_valid = config_valid;
    other.config_error = config_error;
    other.cfg_stage = cfg_stage;
    other.cfg_commit_latch = cfg_commit_latch;
    other.node_packet = node_packet;
    other.node_time = node_time;
    other.lost_clear = lost_clear;
    other.avail_low = avail_low;
    other.avail_high = avail_high;
    other.in_packet = in_packet;
    other.discarding = discarding;
    other.tap_abort = tap_abort;
    other.tap_abort_id = tap_abort_id;
    other.abort_done = abort_done;
    other.other_code = other_code;
    other.other_header = other_header;
    other.header = header;
    other.remaining = remaining;
    other.payload_index = payload_index;
    other.crc = crc;
    other.idle_count = idle_count;
    other.header_cycle = header_cycle;
    other.page_select = page_select;
    other.first_words = first_words;
    other.owner = owner;
    other.port_source = port_source;
    other.discard_source = discard_source;
    other.release_count = release_count;
    other.header_errors = header_errors;
    other.crc_errors = crc_errors;
    other.truncations = truncations;
    other.ownership_errors = ownership_errors;
    other.framing_errors = framing_errors;
    other.last_code = last_code;
    other.last_header = last_header;
    other.error_total = error_total;
    other.credits = credits;
    other.axis_waits = axis_waits;
    other.port_mismatch = port_mismatch;
    other.stage = stage;
    other.ring_valid = ring_valid;
    other.ring_kind = ring_kind;
    other.ring_ok = ring_ok;
    other.ring_data = ring_data;
    other.ring_header = ring_header;
    other.ring_index = ring_index;
    other.ring_packet = ring_packet;
    other.ring_owner = ring_owner;
    other.ring_source = ring_source;
    other.ring_made = ring_made;
    other.stall_trailer_waits = stall_trailer_waits;
    other.deferred_trailer = deferred_trailer;
    other.refused_word = refused_word;
    other.discard_held = discard_held;
    other.frame_order = frame_order;
    other.egress_return = egress_return;
    other.egress_crc = egress_crc;
    other.egress_source = egress_source;
    other.axis_expected = axis_expected;
    other.expected = expected;
    other.choices = choices;
    foreach (scan[k]) other.scan[k] = scan[k].copy();
    foreach (mem[k]) other.mem[k] = mem[k].copy();
    other.irq = irq.copy();
    other.ring_care = ring_care;
    other.egress_exact = egress_exact;
    return other;
  endfunction

  // state comparison for merging candidate worlds, choices of closed windows excluded
  function bit same_as(input enf_model_world other, input longint cycle);
    for (int k = 0; k < int'(node_count); k++) begin
      if (cfg_slice[k] != other.cfg_slice[k] || cfg_chain[k] != other.cfg_chain[k] ||
          cfg_capture[k] != other.cfg_capture[k] || config_valid[k] != other.config_valid[k] ||
          config_error[k] != other.config_error[k] || cfg_stage[k][0] != other.cfg_stage[k][0] ||
          cfg_stage[k][1] != other.cfg_stage[k][1] || cfg_stage[k][2] != other.cfg_stage[k][2] ||
          node_packet[k] != other.node_packet[k] ||
          lost_clear[k] != other.lost_clear[k]) begin
        return 1'b0;
      end
    end
    if (!same_choices(other, cycle) || !other.same_choices(this, cycle)) return 1'b0;
    if ((tap_abort >= cycle || other.tap_abort >= cycle) && tap_abort != other.tap_abort) begin
      return 1'b0;
    end
    if (in_packet != other.in_packet || discarding != other.discarding ||
        header != other.header || remaining != other.remaining ||
        payload_index != other.payload_index || crc != other.crc ||
        idle_count != other.idle_count || header_cycle != other.header_cycle || page_select != other.page_select ||
        first_words != other.first_words || owner != other.owner ||
        release_count != other.release_count || header_errors != other.header_errors ||
        crc_errors != other.crc_errors || truncations != other.truncations ||
        ownership_errors != other.ownership_errors || framing_errors != other.framing_errors ||
        last_code != other.last_code || last_header != other.last_header ||
        credits != other.credits || axis_waits != other.axis_waits ||
        stall_trailer_waits != other.stall_trailer_waits ||
        port_mismatch != other.port_mismatch ||
        stage != other.stage || egress_return != other.egress_return ||
        egress_crc != other.egress_crc || port_source != other.port_source ||
        discard_source != other.discard_source || egress_source != other.egress_source ||
        axis_expected.size() != other.axis_expected.size()) begin
      return 1'b0;
    end
    if (expected.size() != other.expected.size()) return 1'b0;
    foreach (expected[i]) begin
      if (expected[i].valid != other.expected[i].valid) return 1'b0;
      if (expected[i].valid && expected[i].data != other.expected[i].data) return 1'b0;
      if (expected[i].valid && expected[i].care != other.expected[i].care) return 1'b0;
    end
    foreach (scan[k]) if (!scan[k].same_as(other.scan[k])) return 1'b0;
    foreach (mem[k]) if (!mem[k].same_as(other.mem[k])) return 1'b0;
    return 1'b1;
  endfunction

  function bit same_choices(input enf_model_world other, input longint cycle);
    foreach (avail_low[id]) begin
      if (ctx.events[id].sampled + 5 < cycle + 2) continue;
      if (!other.avail_low.exists(id) || other.avail_low[id] != avail_low[id]) return 1'b0;
      if (!other.avail_high.exists(id) || other.avail_high[id] != avail_high[id]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // availability of node k for the word latched at that edge: 0 no, 1 yes, 2 inside the window
  function int avail_at(input int k, input longint latch, output int event_id);
    bit enabled;
    bit powered;
    int power_event;
    longint low;
    longint high;
    enabled = ctx.enable_init[k];
    powered = ctx.power_init[k];
    power_event = -1;
    event_id = -1;
    foreach (ctx.node_events[k].ids[i]) begin
      int id = ctx.node_events[k].ids[i];
      if (ctx.events[id].is_power) begin
        if (ctx.events[id].sampled + 2 <= latch) begin
          powered = ctx.events[id].value;
          power_event = id;
        end
      end else if (ctx.events[id].sampled + 1 <= latch) begin
        enabled = ctx.events[id].value;
      end
    end
    if (!enabled || !powered) return 0;
    if (power_event < 0) return 1;
    low = avail_low.exists(power_event) ? avail_low[power_event] :
        ctx.events[power_event].sampled + 2;
    high = avail_high.exists(power_event) ? avail_high[power_event] :
        ctx.events[power_event].sampled + 5;
    if (latch >= high) return 1;
    if (latch < low) return 0;
    event_id = power_event;
    return 2;
  endfunction

  // results_lost is set for the words latched from the bypass edge of a power-off on
  function bit lost_at(input int k, input longint latch);
    foreach (ctx.node_events[k].ids[i]) begin
      int id = ctx.node_events[k].ids[i];
      longint set_edge;
      if (!ctx.events[id].is_power || ctx.events[id].value) continue;
      set_edge = ctx.events[id].sampled + 2;
      if (set_edge <= latch && set_edge > lost_clear[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // off transitions of node k between its last word and this one, and the first power-off edge
  function bit went_off(input int k, input longint latch, output bit powered_off,
                        output longint power_edge);
    bit off;
    off = 1'b0;
    powered_off = 1'b0;
    power_edge = -1;
    foreach (ctx.node_events[k].ids[i]) begin
      int id = ctx.node_events[k].ids[i];
      longint effective;
      if (ctx.events[id].value) continue;
      effective = ctx.events[id].sampled + (ctx.events[id].is_power ? 2 : 1);
      if (effective > node_time[k] && effective <= latch) begin
        off = 1'b1;
        if (ctx.events[id].is_power && !powered_off) power_edge = ctx.events[id].sampled;
        if (ctx.events[id].is_power) powered_off = 1'b1;
      end
    end
    return off;
  endfunction

  function logic [15:0] membership(input int k);
    return cfg_capture[k][31:16];
  endfunction

  function bit header_matches(input int k, input logic [WordWidth-1:0] word);
    case (word[27:26])
      DEST_UNICAST: return int'(word[25:20]) == k;
      DEST_GROUP: return membership(k) [word[23:20]];
      DEST_BROADCAST: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function bit is_summary(input logic [WordWidth-1:0] word);
    return word[31:28] == OP_STATUS && (word[27:26] == DEST_GROUP || word[27:26] == DEST_BROADCAST);
  endfunction

  function bit owns_word(input int k);
    if (!ring_valid || ring_kind != KIND_PAYLOAD || ring_header[31:28] != OP_STATUS) return 1'b0;
    if (ring_header[27:26] == DEST_UNICAST) begin
      return int'(ring_header[25:20]) == k && ring_index >= 1 && ring_index <= 16;
    end
    if (is_summary(ring_header)) return ring_index == k + 1;
    return 1'b0;
  endfunction

  function logic [WordWidth-1:0] status_word(input int k, input bit results_lost);
    enf_node_status_t status;
    status = '0;
    status.marker = StatusMarker;
    status.node_id = k[5:0];
    status.available = 1'b1;
    status.results_lost = results_lost;
    status.config_valid = config_valid[k];
    status.config_error = config_error[k];
    status |= scan[k].status_bits();
    ring_care &= scan[k].status_care(node_time[k]);
    status |= mem[k].status_bits();
    ring_care &= mem[k].status_care(node_time[k]);
    if (node_time[k] < ctx.fuse_open_until) begin
      ring_care[19] = 1'b0;
      ring_care[20] = 1'b0;
    end
    return status;
  endfunction

  // While a repair command may still be running, the repair state it writes is open: pages 7 to
  // 15, and the command error fields of page 4 that a refused soft repair sets.
  function logic [WordWidth-1:0] repair_command_care(input int k, input int page, input int index);
    if (node_time[k] >= ctx.fuse_open_until) return '1;
    if (page >= 7) return '0;
    if (page == 4 && index == 1) return 32'hFF00_E1FF;
    return '1;
  endfunction

  function logic [WordWidth-1:0] page_word(input int k, input int index, input bit results_lost);
    if (page_select[3:0] >= 4'd4) begin
      ring_care &= mem[k].page_care(int'(page_select[3:0]), index, node_time[k]);
      ring_care &= repair_command_care(k, int'(page_select[3:0]), index);
      return mem[k].page_word(int'(page_select[3:0]), index);
    end
    if (page_select[3:0] != 4'd0) begin
      ring_care &= scan[k].page_care(int'(page_select[3:0]), node_time[k]);
      return scan[k].page_word(int'(page_select[3:0]), index);
    end
    if (index == 5) begin
      ring_care &= scan[k].held_care(node_time[k]);
      return scan[k].held_word();
    end
    case (index)
      1: return status_word(k, results_lost);
      2: return cfg_slice[k];
      3: return cfg_chain[k];
      4: return cfg_capture[k];
      6: return 32'h0000_0003;
      default: return '0;
    endcase
  endfunction

  function logic [WordWidth-1:0] controller_word(input int index);
    logic [WordWidth-1:0] word;
    word = '0;
    if (page_select[3:0] != 4'd0) return word;
    case (index)
      1: word = {crc_errors, header_errors};
      2: word = {ownership_errors, truncations};
      3: word = {16'h0000, framing_errors};
      4: begin
        word[3:0] = last_code;
        word[5:4] = owner;
        word[6]   = ctx.lock_valid;
        word[8:7] = ctx.lock_owner;
      end
      5: word = last_header;
      6: begin
        if (ctx.fuse == null) begin
          word = ctx.fuse_status;
        end else begin
          word = ctx.fuse.status();
          ring_care &= (fill_cycle < ctx.fuse_open_until) ? '0 : ctx.fuse.status_care();
        end
      end
      7: begin
        logic [WordWidth-1:0] care;
        bist_status_word(fill_cycle, word, care);
        ring_care &= care;
        if (!ctx.command_hold_known(fill_cycle)) ring_care[17] = 1'b0;
      end
      8: begin
        word[7:0] = ctx.node_count[7:0];
        word[8]   = ctx.enable_axis;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  // Scheduler status word of a cycle. The model knows every request and every stop by then, so
  // the word is exact before any grant can have fallen and while no repair command may hold the
  // grants.
  function void bist_status_word(input longint cycle, output logic [WordWidth-1:0] word,
                                 output logic [WordWidth-1:0] care);
    bit exact;
    if (cycle > irq.sched_cycle) begin
      sched_advance(cycle);
      take_grants();
    end
    exact = cycle == irq.sched_cycle && irq.pointer_known && ctx.command_hold_known(cycle) &&
        cycle < irq.release_bound();
    irq.bist_status(word, care, exact);
  endfunction

  function logic [CounterWidth-1:0] saturate(input logic [CounterWidth-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  function void count_error(input int code, input logic [WordWidth-1:0] word, input longint cycle);
    case (code)
      ERR_OPCODE, ERR_DEST, ERR_RESERVED, ERR_LENGTH, ERR_STATUS_NORET:
      header_errors = saturate(header_errors);
      ERR_CRC: crc_errors = saturate(crc_errors);
      ERR_STALL, ERR_EARLY_LAST, ERR_TAP_ABORT: truncations = saturate(truncations);
      ERR_OWNERSHIP: ownership_errors = saturate(ownership_errors);
      default: framing_errors = saturate(framing_errors);
    endcase
    last_code   = code[3:0];
    last_header = word;
    error_total++;
    ctx.log_setup($sformatf("err %0d", cycle), cycle, $sformatf(
                  "ingress error %s on header %08h", error_name(code), word), -1);
  endfunction

  // idle for the release time and the stall limit: the owner's source offers nothing
  function bit owner_idle(input enf_model_input_t in);
    case (owner)
      OWNER_AXIS: return !in.axis_offered;
      OWNER_TAP: return !(in.other_valid && in.other_source == SRC_TAP);
      default: return !in.tp_valid;
    endcase
  endfunction

  function bit lock_allows(input enf_owner_e port);
    return !ctx.lock_valid || ctx.lock_owner == port;
  endfunction

  // The ingress takes a TAP word that it discards at its first offer, which node 0 never shows.
  // That is a word of a discard, or a header that fails the check at a ring that the TAP bridge
  // holds or is granted in this cycle.
  function bit tap_word_discarded(input longint cycle, input enf_model_input_t in,
                                  input logic [WordWidth-1:0] data);
    if (cycle == tap_abort || stall_trailer_waits) return 1'b0;
    case (owner)
      OWNER_TAP: begin
        if (discarding) return discard_source == SRC_TAP;
        if (in_packet) return 1'b0;
      end
      OWNER_NONE: begin
        if (in.tp_valid && lock_allows(OWNER_TEST_PORT)) return 1'b0;
        if (!lock_allows(OWNER_TAP)) return 1'b0;
      end
      default: return 1'b0;
    endcase
    return header_error(data, node_count) != ERR_NONE;
  endfunction

  // the port that the grant rule picks at a ring with no owner, under a given lock
  function enf_owner_e grant_under(input enf_model_input_t in, input bit lock_valid,
                                   input logic [1:0] lock_owner);
    bit tap_offers = in.tap_free ? in.other_valid && in.other_source == SRC_TAP : in.tap_must;
    if (owner != OWNER_NONE) return owner;
    if (in.tp_valid && (!lock_valid || lock_owner == OWNER_TEST_PORT)) return OWNER_TEST_PORT;
    if (tap_offers && (!lock_valid || lock_owner == OWNER_TAP)) return OWNER_TAP;
    if (in.axis_offered && (!lock_valid || lock_owner == OWNER_AXIS)) return OWNER_AXIS;
    return OWNER_NONE;
  endfunction

  // whether the owner's idle cycle completes a given release time
  function bit releases_under(input enf_model_input_t in, input int unsigned release_time);
    if (owner == OWNER_NONE || in_packet || discarding || in.other_valid) return 1'b0;
    if (!owner_idle(in)) return 1'b0;
    return release_count + 1 >= (release_time == 0 ? 1 : release_time);
  endfunction

  function void port_fault(input longint cycle, input string text);
    if (port_mismatch == "") port_mismatch = $sformatf("edge %0d: %s", cycle, text);
  endfunction

  // grant, release and ready, checked against the transfers that the design made
  function void port_decision(input longint cycle, ref enf_model_input_t in);
    bit tap_seen = in.other_valid && in.other_source == SRC_TAP;
    bit axis_seen = in.other_valid && in.other_source == SRC_AXIS;
    bit axis_may;
    bit axis_must;
    bit needs_credit = axis_needs_credit(in);

    // A word pushed before a TCK reset can still transfer up to edge e+1, where it no longer has
    // to, and never from edge e+2 on.
    if (in.tap_stale && cycle >= tap_abort) begin
      if (tap_seen) port_fault(cycle, "TAP bridge word taken at edge e+2 or later of a TCK reset");
      abort_cut = in.tap_must && cycle == tap_abort && owner == OWNER_TAP;
      in.tap_may = 1'b0;
      in.tap_must = 1'b0;
    end else if (in.tap_stale && cycle == tap_abort - 1) begin
      in.tap_must = 1'b0;
    end

    // ready of the AXI4-Stream port under the credit rule
    axis_may = in.axis_offered && (!needs_credit || credit_held());
    axis_must = axis_may;

    // a stall trailer that waits for a credit holds the port off until it is placed
    if (stall_trailer_waits) begin
      axis_may = 1'b0;
      axis_must = 1'b0;
    end

    case (owner)
      OWNER_NONE: begin
        if (in.tp_valid && lock_allows(OWNER_TEST_PORT)) begin
          if (tap_seen) port_fault(cycle, "TAP bridge word taken while the test port is granted");
          if (axis_seen) port_fault(cycle, "AXI4-Stream word taken while the test port is granted");
        end else begin
          bit tap_wants = in.tap_must && !in.tap_free && lock_allows(OWNER_TAP);
          if (tap_seen && !in.tap_free && !(in.tap_may && lock_allows(OWNER_TAP))) begin
            port_fault(cycle, ctx.lock_valid && ctx.lock_owner != OWNER_TAP ?
                       "TAP bridge granted against the lock" :
                       "TAP bridge word taken before it can have reached the ingress");
          end
          if (tap_wants && !tap_seen) port_fault(cycle, "TAP bridge word not granted with no owner");
          if (axis_seen && (tap_seen || tap_wants)) begin
            port_fault(cycle, "AXI4-Stream granted while the TAP bridge presents a word");
          end else if (axis_seen && !lock_allows(OWNER_AXIS)) begin
            port_fault(cycle, "AXI4-Stream granted against the lock");
          end else if (axis_seen && !axis_may) begin
            port_fault(cycle, "AXI4-Stream word taken with no egress credit");
          end

          // tready may be low in the grant cycle, and the word is then due at the next edge
          if (!tap_seen && !tap_wants && !axis_seen && in.axis_offered &&
              lock_allows(OWNER_AXIS) && port_mismatch == "") begin
            owner = OWNER_AXIS;
            port_source = SRC_AXIS;
            release_count = 0;
            axis_waits = 1'b1;
          end
        end
      end
      OWNER_TEST_PORT: begin
        if (tap_seen) port_fault(cycle, "TAP bridge word taken while the test port owns the ring");
        if (axis_seen) port_fault(cycle, "AXI4-Stream word taken while the test port owns the ring");
      end
      OWNER_TAP: begin
        if (axis_seen) port_fault(cycle, "AXI4-Stream word taken while the TAP bridge owns the ring");
        if (!in.tap_free) begin
          if (tap_seen && !in.tap_may) port_fault(cycle, "TAP bridge word taken before it can have reached the ingress");
          if (!tap_seen && in.tap_must) port_fault(cycle, "TAP bridge owner's word not taken");
        end
      end
      default: begin
        if (tap_seen) port_fault(cycle, "TAP bridge word taken while AXI4-Stream owns the ring");
        if (axis_seen && !axis_may) port_fault(cycle, "AXI4-Stream word taken with no egress credit");
        if (!axis_seen && axis_must) begin
          port_fault(cycle, $sformatf("axis_in_tready low for the owner with %0d credits", credits));
        end
      end
    endcase
    if (axis_seen || !in.axis_offered) axis_waits = 1'b0;
  endfunction

  // the offered AXI4-Stream word belongs to a returning packet and is not discarded
  function bit axis_needs_credit(input enf_model_input_t in);
    if (in_packet && port_source == SRC_AXIS) return header[19];
    if (discarding && discard_source == SRC_AXIS) return 1'b0;
    return in.axis_data[19];
  endfunction

  // The count takes a credit pulse at the end of its cycle, so a ready decision in the pulse
  // cycle does not see that credit.
  function bit credit_held();
    return credits > 0;
  endfunction

  // Every word of a returning AXI4-Stream packet that enters the ring spends a credit. The
  // trailer that the ingress makes at a stall closure is such a word, because the egress sends
  // it on axis_out as well.
  function bit spends_credit();
    if (!ring_valid || ring_source != SRC_AXIS || port_source != SRC_AXIS) return 1'b0;
    return ring_kind == KIND_HEADER ? ring_data[19] : header[19];
  endfunction

  // credits returned one cycle after the transfer on axis_out
  function void credit_update(input enf_model_input_t in);
    if (spends_credit()) credits--;
    if (in.credit_returned) credits++;
  endfunction

  function void clear_errors(input longint cycle, input string why);
    header_errors = '0;
    crc_errors = '0;
    truncations = '0;
    ownership_errors = '0;
    framing_errors = '0;
    last_code = '0;
    last_header = '0;
    ctx.log_setup($sformatf("clear %0d", cycle), cycle, why, -1);
  endfunction

  // The stall trailer of a returning AXI4-Stream packet needs a credit. With none held it waits,
  // and the port is held off until the first cycle with a credit.
  function bit stall_trailer_delayed();
    return port_source == SRC_AXIS && header[19] && !credit_held();
  endfunction

  function void stall_trailer(input longint cycle);
    stall_trailer_waits = 1'b0;
    bad_trailer(cycle, ERR_STALL);
    if (port_source != SRC_TEST_PORT) begin
      discarding = 1'b1;
      discard_source = port_source;
    end
  endfunction

  function void bad_trailer(input longint cycle, input int code);
    ring_made = code != ERR_EARLY_LAST;
    count_error(code, header, cycle);
    ctx.note_end(header_cycle, cycle, code);
    in_packet = 1'b0;
    release_count = 0;
    ring_valid = 1'b1;
    ring_kind = KIND_TRAILER;
    ring_ok = 1'b0;
    ring_data = '0;
    ring_index = -2;
  endfunction

  // ingress: port registers and check stage
  function void ingress(input longint cycle, input enf_model_input_t in);
    enf_owner_e owner_before;
    bit dropped;
    longint errors_before = error_total;
    logic [WordWidth-1:0] frame_word;
    ring_valid = 1'b0;
    ring_made = 1'b0;
    deferred_trailer = 1'b0;
    ring_kind = KIND_NONE;
    ring_ok = 1'b0;
    ring_data = '0;
    ring_index = -1;
    ring_owner = OwnerNone;
    ring_care = '1;
    ring_packet = -1;
    ring_header = header;
    ring_source = port_source;
    fill_cycle = cycle + 1;
    refused_word = 1'b0;
    discard_held = 1'b0;
    frame_order = 1'b0;
    abort_acted = 1'b0;
    abort_closed = 1'b0;
    abort_cut = 1'b0;
    abort_grant = 1'b0;

    // a register clear acts ahead of an error counted at the same edge
    foreach (ctx.error_clears[i]) begin
      if (ctx.error_clears[i] <= cycle + 1 && ctx.error_clears[i] > cycle) begin
        clear_errors(cycle, "ERROR_CLEAR write");
      end
    end

    // test-port words that the ring does not take are dropped one by one, also when the lock
    // refuses the test port at a ring with no owner
    owner_before = owner;
    port_decision(cycle, in);
    refused_word = in.tp_valid && owner_before == OWNER_NONE && !lock_allows(OWNER_TEST_PORT);
    dropped = refused_word ||
        in.tp_valid && (in.other_valid || owner == OWNER_TAP || owner == OWNER_AXIS);
    if (dropped) in.tp_valid = 1'b0;
    check_stage(cycle, in);

    // the first grant after an abort, and a closure of a TAP packet that the model did not make
    abort_grant = cycle == abort_done + 1 && owner_before == OWNER_NONE && (in.tp_valid ||
        in.other_valid && in.other_source == SRC_AXIS || axis_waits);
    if (in.tap_close && !(ring_made && port_source == SRC_TAP)) begin
      port_fault(cycle, "TAP bridge packet closed by the ingress where the model keeps it open");
    end

    // A dropped word counts from the next cycle, so a controller frame word of the same edge
    // reads the counters and the last error without it.
    if (dropped) begin
      last_error_open = error_total != errors_before;
      other_code = last_code;
      other_header = last_header;
      frame_word = ring_data;
      count_error(ERR_OWNERSHIP, in.tp_data, cycle);
      if (ring_owner == OwnerHead && ring_index >= 1 && ring_index <= 5) begin
        frame_order = controller_word(ring_index) != frame_word;
      end
    end
  endfunction

  function void check_stage(input longint cycle, input enf_model_input_t in);
    int error;
    bit valid;
    bit last;
    bit idle;
    logic [WordWidth-1:0] data;
    enf_source_e source;
    if (in.other_valid) begin
      valid = 1'b1;
      data = in.other_data;
      last = in.other_last;
      source = in.other_source;
    end else begin
      valid = in.tp_valid;
      data = in.tp_valid ? in.tp_data : '0;
      last = 1'b0;
      source = SRC_TEST_PORT;
    end
    idle = !valid && owner_idle(in);

    // the abort of a TCK reset ends the TAP bridge's ownership and closes its packet
    if (cycle == tap_abort && owner == OWNER_TAP) begin
      abort_acted = 1'b1;
      abort_done = cycle;
      if (in_packet) begin
        ring_packet = header_cycle;
        bad_trailer(cycle, ERR_TAP_ABORT);
        abort_closed = 1'b1;
      end
      discarding = 1'b0;
      idle_count = 0;
      release_count = 0;
      owner = OWNER_NONE;
      return;
    end

    if (stall_trailer_waits) begin
      ring_packet = header_cycle;
      if (idle) idle_count++;
      if (credit_held()) begin
        stall_trailer(cycle);
        deferred_trailer = 1'b1;
      end
      return;
    end

    if (discarding) begin
      if (discard_source == SRC_TEST_PORT) begin
        if (!valid) begin
          discarding = 1'b0;
        end else begin
          ring_packet = header_cycle;
          ctx.note_end(header_cycle, cycle, ERR_NONE);
        end
      end else if (valid) begin
        ring_packet = header_cycle;
        ctx.note_end(header_cycle, cycle, ERR_NONE);
        if (last) discarding = 1'b0;
        idle_count = 0;
        release_count = 0;
      end else if (idle) begin
        // The port keeps the ring through any idle run, and only the stall limit ends the
        // discard early, with no error. That cycle still belongs to the packet, so the release
        // time counts from the next one.
        idle_count++;
        discard_held = idle_count >= (ctx.release_time == 0 ? 1 : ctx.release_time);
        if (ctx.stall_limit != 0 && idle_count >= ctx.stall_limit) begin
          discarding = 1'b0;
          idle_count = 0;
          release_count = 0;
        end
      end
      return;
    end

    if (!in_packet) begin
      if (!valid) begin
        if (owner != OWNER_NONE && idle) begin
          release_count++;
          if (release_count >= ctx.release_time || release_count >= 1 && ctx.release_time == 0) begin
            owner = OWNER_NONE;
          end
        end
        return;
      end
      owner = owner_of_source(source);
      port_source = source;
      ring_source = source;
      release_count = 0;
      header_cycle = cycle;
      ring_packet = cycle;
      error = header_error(data, node_count);
      if (error == ERR_NONE && source == SRC_AXIS && last && data[15:0] != '0) begin
        error = ERR_EARLY_LAST;
      end
      ctx.note_header(cycle, data, error);
      if (error != ERR_NONE) begin
        header = data;
        idle_count = 0;
        count_error(error, data, cycle);
        discarding = (source == SRC_TEST_PORT) || !last;
        discard_source = source;
        return;
      end
      in_packet = 1'b1;
      header = data;
      remaining = data[15:0];
      payload_index = 0;
      crc = enf_dpi_crc32(0, data);
      idle_count = 0;
      page_select = '0;
      first_words = '{default: '0};
      ring_valid = 1'b1;
      ring_kind = KIND_HEADER;
      ring_data = data;
      ring_header = data;
      ring_index = 0;
      return;
    end

    ring_packet = header_cycle;
    if (!valid) begin
      if (!idle) return;
      idle_count++;

      // The bad trailer takes the slot of the idle cycle that completes the limit. The test port
      // has been idle all along, so its next word is a header, while the other ports discard the
      // rest of the packet.
      if (ctx.stall_limit != 0 && idle_count == ctx.stall_limit) begin
        idle_count = 0;
        if (stall_trailer_delayed()) begin
          stall_trailer_waits = 1'b1;
          return;
        end
        stall_trailer(cycle);
      end
      return;
    end

    idle_count = 0;
    if (remaining != 0) begin
      if (port_source == SRC_AXIS && last) begin
        bad_trailer(cycle, ERR_EARLY_LAST);
        return;
      end
      ring_data = data;
      if (payload_index == 0) page_select = data;
      if (payload_index < 3) first_words[payload_index] = data;
      if (header[31:28] == OP_STATUS && header[27:26] == DEST_CONTROLLER &&
          payload_index >= 1 && payload_index <= 16) begin
        ring_data  = controller_word(payload_index);
        ring_owner = OwnerHead;
      end
      crc = enf_dpi_crc32(crc, data);
      ring_valid = 1'b1;
      ring_kind = KIND_PAYLOAD;
      ring_index = payload_index;
      payload_index++;
      remaining--;
      return;
    end

    ring_valid = 1'b1;
    ring_kind = KIND_TRAILER;
    ring_ok = data == crc;
    ring_data = data;
    ring_index = -2;
    in_packet = 1'b0;
    release_count = 0;
    if (!ring_ok) count_error(ERR_CRC, header, cycle);
    else if (port_source == SRC_AXIS && !last) count_error(ERR_NO_LAST, header, cycle);
    if (port_source == SRC_AXIS && !last) begin
      discarding = 1'b1;
      discard_source = SRC_AXIS;
    end
    ctx.note_end(header_cycle, cycle, ring_ok ? ERR_NONE : ERR_CRC);
    if (ring_ok && header[31:28] == OP_CTRL) begin
      if (first_words[0][3:0] == CTRL_CLEAR_ERRORS && first_words[0][31:4] == '0) begin
        clear_errors(cycle, "CTRL clear ingress errors");
      end else if (ctx.fuse != null) begin
        ctx.ctrl_command(cycle, first_words[0]);
      end
    end
  endfunction

  // power-on windows that the word meets, resolved before any state changes
  function bit node_fork(input longint cycle, output enf_fork_t request);
    request.kind = FORK_NONE;
    if (!ring_valid) return 1'b0;
    for (int k = 0; k < int'(node_count); k++) begin
      longint latch;
      int event_id;
      latch = cycle + k + 2;
      if (avail_at(k, latch, event_id) == 2) begin
        request.kind = FORK_AVAIL;
        request.event_id = event_id;
        request.latch_edge = latch;
        request.node = k;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void decide(input enf_fork_t request, input int choice);
    choices = {choices, $sformatf(" %s/%0d@%0d", request.kind.name(), choice, request.latch_edge)};
    case (request.kind)
      FORK_AVAIL: begin
        if (!avail_low.exists(request.event_id)) begin
          avail_low[request.event_id]  = ctx.events[request.event_id].sampled + 2;
          avail_high[request.event_id] = ctx.events[request.event_id].sampled + 5;
        end
        if (choice == 0) avail_high[request.event_id] = request.latch_edge;
        else avail_low[request.event_id] = request.latch_edge + 1;
      end
      FORK_LAST_ERROR: begin
        if (choice == 1) begin
          last_code = other_code;
          last_header = other_header;
        end
      end
      default: ;
    endcase
  endfunction

  // one word and the node-window writes of one cycle through every node, in ring order
  function void nodes(input longint cycle);
    enf_node_write_t writes[$];
    if (ctx.node_writes.exists(cycle)) writes = ctx.node_writes[cycle];
    if (!ring_valid && writes.size() == 0) begin
      for (int k = 0; k < int'(node_count); k++) begin
        if (off_due(k, cycle + k + 2) || stop_due(k, cycle + k + 2)) catch_up(k, cycle + k + 2);
      end
      if (stops_deferred()) begin
        sched_advance(cycle + 2);
        take_grants();
      end
      return;
    end
    for (int k = 0; k < int'(node_count); k++) begin
      longint latch = cycle + k + 2;
      bit written = 1'b0;
      foreach (writes[i]) written |= writes[i].node == k;
      if (!ring_valid && !written) begin
        if (off_due(k, latch) || stop_due(k, latch)) catch_up(k, latch);
        continue;
      end
      catch_up(k, latch);

      // a write that reaches the node in the cycle before the word's latch edge commits a
      // configuration that the word already sees as a header, and an ACTION request of that
      // cycle comes after a REPAIR or MBIST trailer that the node takes at the same time.
      foreach (writes[i]) if (writes[i].node == k) cfg_register(k, latch, writes[i]);
      if (ring_valid) node_word(k, latch, cycle);
      foreach (writes[i]) if (writes[i].node == k) repair_register(k, latch, writes[i]);
      irq_node(k, latch);
    end
    sched_advance(cycle + 2);
    take_grants();
  endfunction

  // A power-off resets the partition at its own edge rather than at the next word, so that
  // register reads between the power cycle and the next word see the reset state.
  function bit off_due(input int k, input longint latch);
    foreach (ctx.node_events[k].ids[i]) begin
      int id = ctx.node_events[k].ids[i];
      longint effective;
      if (!ctx.events[id].is_power || ctx.events[id].value) continue;
      effective = ctx.events[id].sampled + 2;
      if (effective > node_time[k] && effective <= latch) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A disable stops the session of an idle node at its own edge too, so that the session is
  // settled without waiting for the next word.
  function bit stop_due(input int k, input longint latch);
    if (!mem[k].session_open) return 1'b0;
    foreach (ctx.node_events[k].ids[i]) begin
      int id = ctx.node_events[k].ids[i];
      longint effective;
      if (ctx.events[id].is_power || ctx.events[id].value) continue;
      effective = ctx.events[id].sampled + 1;
      if (effective > node_time[k] && effective <= latch) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit stops_deferred();
    foreach (mem[k]) if (mem[k].stop_deferred || mem[k].flags_deferred) return 1'b1;
    return 1'b0;
  endfunction

  // power and enable changes of node k up to a latch edge, where the scheduler may be brought up
  // to cycle latch - k
  function void catch_up(input int k, input longint latch);
    bit powered_off;
    longint power_edge;
    if (went_off(k, latch, powered_off, power_edge)) begin
      if (node_packet[k] != NODE_IDLE) node_packet[k] = NODE_IGNORING;
      mbist_stop(k, mbist_stop_cycle(k, latch), powered_off, latch - k);
      if (powered_off) begin
        scan[k].power_cut(power_edge + 1);
        reset_partition(k);
      end
    end
    node_time[k] = latch;
  endfunction

  // Cycle t in which the MBIST engine of node k first sees the earliest disable or power-off that
  // the node applies between its last word and this latch. The engine sees a disable in the cycle
  // in which the node first samples it, and a power-off holds the partition in reset from the
  // cycle after the first synchronizer edge.
  function longint mbist_stop_cycle(input int k, input longint latch);
    longint stop = Never;
    foreach (ctx.node_events[k].ids[i]) begin
      int id = ctx.node_events[k].ids[i];
      longint effective;
      if (ctx.events[id].value) continue;
      effective = ctx.events[id].sampled + (ctx.events[id].is_power ? 2 : 1);
      if (effective > node_time[k] && effective <= latch && ctx.events[id].sampled < stop) begin
        stop = ctx.events[id].sampled;
      end
    end
    return stop;
  endfunction

  // Lanes that page 4 shows for a session stopped in cycle t: those of a grant that the engine
  // saw by then.
  function int unsigned mbist_stop_lanes(input int k, input longint stop);
    if (!irq.was_granted(k) || irq.grant_cycle[k] > stop) return 0;
    return irq.grant_lanes[k];
  endfunction

  // The outcome of a disable or power-off that the engine first sees in cycle t, from the
  // session's grant. A disable after the last done pulse stops nothing. Without a grant by cycle
  // t+1 the lanes never started, and a grant after the scheduler horizon starts its lanes too
  // late for any record by cycle t when the horizon is at most ten cycles short of it. Further
  // down the ring the horizon lags the stop by up to the node number, so such a stop is settled
  // once the scheduler reaches cycle t. Where a repair command or an unknown pointer leaves the
  // grants inexact, the outcome stays open.
  function void mbist_stop(input int k, input longint stop, input bit powered_off,
                           input longint horizon);
    enf_mem_node node = mem[k];
    if (!node.session_open) return;
    if (node.session_empty) begin
      if (!powered_off) node.stop_empty_session(stop);
      return;
    end
    sched_advance(horizon);

    if (!irq.was_granted(k) && irq.sched_cycle < stop - 10) begin
      if (powered_off) node.defer_power_off(stop);
      else node.defer_stop(stop);
      return;
    end
    mbist_stop_outcome(k, stop, powered_off);
  endfunction

  function void mbist_stop_outcome(input int k, input longint stop, input bit powered_off);
    enf_mem_node node = mem[k];
    if (irq.was_granted(k) ? !irq.grant_exact[k] : irq.unsure || !irq.pointer_known) begin
      if (!powered_off) node.stop_session();
      return;
    end
    if (irq.was_granted(k)) begin
      longint lane_start = irq.grant_cycle[k] + 2;
      enf_lane_plan plan = node.lane_plan(node.outcome, irq.grant_lanes[k]);
      if (powered_off) begin
        node.power_off_flags(stop, stop - 5 - lane_start, irq.grant_lanes[k]);
      end else if (stop <= lane_start + plan.last_done) begin
        node.stop_timed(stop, stop - lane_start, irq.grant_lanes[k], mbist_stop_lanes(k, stop));
      end
      return;
    end
    if (powered_off) node.power_off_flags(stop, -1, 1);
    else node.stop_timed(stop, -1, 1, 0);
    node.lanes_pending = irq.sched_cycle < stop;
  endfunction

  // A deferred stop of cycle t once the scheduler has decided the grants of cycle t. A session
  // that its grant let end before the stop goes on as if never stopped.
  function void mbist_settle(input int k);
    enf_mem_node node = mem[k];
    if (node.stop_deferred && irq.sched_cycle >= node.stop_cycle) begin
      node.stop_deferred = 1'b0;
      node.session_open  = 1'b1;
      mbist_stop_outcome(k, node.stop_cycle, 1'b0);
    end
    if (node.flags_deferred && irq.sched_cycle >= node.flags_stop) begin
      bit granted = irq.was_granted(k) && irq.grant_cycle[k] <= node.flags_stop;
      bit known = granted ? irq.grant_exact[k] : !irq.unsure && irq.pointer_known;
      node.settle_flags(known, granted ? irq.grant_cycle[k] + 2 : -1, irq.grant_lanes[k]);
    end
  endfunction

  // Scheduler brought up to a cycle with the stops of requesting nodes in their own cycles
  function void sched_advance(input longint horizon);
    int k;
    longint stop;
    while (sched_next_stop(horizon, k, stop)) begin
      if (irq.sched_cycle > stop + 1) begin
        $error("model: the stop of node %0d in cycle %0d reached the scheduler in cycle %0d", k,
               stop, irq.sched_cycle);
      end
      if (stop + 1 > irq.sched_cycle) irq.advance(stop + 1, ctx.mem, ctx.fuse_open_until);
      sched_stop(k, stop);
    end
    irq.advance(horizon, ctx.mem, ctx.fuse_open_until);
    for (int n = 0; n < int'(node_count); n++) begin
      if (mem[n].stop_deferred || mem[n].flags_deferred) mbist_settle(n);
    end
  endfunction

  // the earliest stop of a requesting node whose request falls by the horizon
  function bit sched_next_stop(input longint horizon, output int node, output longint stop);
    node = -1;
    stop = Never;
    for (int k = 0; k < int'(node_count); k++) begin
      if (irq.request[k] == 0) continue;
      foreach (ctx.node_events[k].ids[i]) begin
        int id = ctx.node_events[k].ids[i];
        longint cycle = ctx.events[id].sampled;
        if (ctx.events[id].value || cycle + 1 > horizon || cycle + 1 < irq.request_cycle[k])
          continue;
        if (irq.grant[k] != 0 && irq.release_at[k] <= cycle + 2) continue;
        if (cycle < stop) begin
          stop = cycle;
          node = k;
        end
      end
    end
    return node >= 0;
  endfunction

  // A node stopped in cycle t lowers its request in cycle t+1, so the scheduler can still grant
  // it in that cycle, and a grant that it holds is 0 from cycle t+2.
  function void sched_stop(input int k, input longint stop);
    mbist_settle(k);
    if (irq.grant[k] != 0 ? !irq.grant_exact[k] : irq.unsure || !irq.pointer_known) begin
      irq.unsure = 1'b1;
    end
    if (mem[k].lanes_pending && mem[k].stop_cycle == stop) begin
      mem[k].lanes_granted = mbist_stop_lanes(k, stop);
      mem[k].lanes_pending = 1'b0;
    end
    if (irq.grant[k] != 0) begin
      irq.release_at[k]  = stop + 2;
      irq.release_min[k] = stop + 2;
    end else begin
      irq.release_session(k);
    end
  endfunction

  // a stop of the node's last request that the scheduler applies in its own cycle
  function bit sched_stop_timed(input int k);
    foreach (ctx.node_events[k].ids[i]) begin
      int id = ctx.node_events[k].ids[i];
      if (!ctx.events[id].value && ctx.events[id].sampled + 1 >= irq.request_cycle[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void node_word(input int k, input longint latch, input longint cycle);
    int event_id;
    int available;
    bit results_lost;
    bit scan_taken;
    available = avail_at(k, latch, event_id);
    results_lost = lost_at(k, latch);

    if (ring_kind == KIND_HEADER) begin
      if (available == 0) node_packet[k] = NODE_IGNORING;
      else node_packet[k] = header_matches(k, ring_data) ? NODE_DELIVERED : NODE_NOT_MATCHED;
    end else if (available == 0 && node_packet[k] != NODE_IDLE) begin
      node_packet[k] = NODE_IGNORING;
    end

    scan_taken = enf_mem_hooks::node_word(this, k, latch, available == 1 &&
                                          node_packet[k] == NODE_DELIVERED);
    enf_scan_hooks::node_word(this, k, latch, available == 1 && node_packet[k] == NODE_DELIVERED &&
                              scan_taken);

    // a node that missed the header or left mid-packet stays bypassed until the trailer
    if (owns_word(k)) begin
      ring_owner = k;
      if (available == 0 || node_packet[k] == NODE_IGNORING) begin
        ring_data = unavailable_word(k, results_lost);
      end else if (node_packet[k] == NODE_DELIVERED) begin
        if (is_summary(ring_header)) ring_data = status_word(k, results_lost);
        else ring_data = page_word(k, ring_index, results_lost);
      end
    end

    if (ring_kind == KIND_TRAILER) begin
      if (available == 1 && node_packet[k] == NODE_DELIVERED && ring_ok) commit(k, latch, cycle);
      node_packet[k] = NODE_IDLE;
    end
  endfunction

  // a configuration in force for the header latched at an edge, from a packet or CFG_COMMIT
  function void configure(input int k, input logic [WordWidth-1:0] words[3], input longint cycle,
                          input string source);
    bit legal = cfg_legal(words[0], words[1], words[2], ctx.enable_compare);
    cfg_slice[k] = words[0];
    cfg_chain[k] = words[1];
    cfg_capture[k] = words[2];
    config_valid[k] = legal && words[0][25:24] != SCAN_OFF;
    config_error[k] = !legal;
    ctx.log_setup($sformatf("cfg %0d %s", cycle, source), cycle, $sformatf(
                  "CFG %08h %08h %08h (%s) from %s", words[0], words[1], words[2],
                  legal ? "legal" : "refused", source), k);
  endfunction

  // CFG_STAGE0 to CFG_STAGE2 and CFG_COMMIT, reaching the node in the cycle before the latch
  function void cfg_register(input int k, input longint latch, input enf_node_write_t write);
    if (write.register >= NodeRegCfgStage0 && write.register < NodeRegCfgCommit) begin
      cfg_stage[k][write.register-NodeRegCfgStage0] = write.data;
      return;
    end
    if (write.register != NodeRegCfgCommit || !write.data[0]) return;

    // a CFG trailer in the node's hop register in the same cycle wins, and the write is lost
    if (cfg_commit_latch[k] == latch - 1) begin
      ctx.log_setup($sformatf("cfg commit lost %0d", latch - k - 2), latch - k - 2,
                    "CFG_COMMIT beside a CFG trailer", k);
      return;
    end
    configure(k, cfg_stage[k], latch - k - 2, "CFG_COMMIT");
    scan[k].config_commit(latch - 1, config_valid[k]);
  endfunction

  // ACTION and STORE_REMOVE, requests in the cycle before the latch
  function void repair_register(input int k, input longint latch, input enf_node_write_t write);
    case (write.register)
      NodeRegAction: begin
        int code = mem[k].action(latch, write.data, 1'b1);
        ctx.log_setup($sformatf("action %0d", latch - k - 2), latch - k - 2, $sformatf(
                      "ACTION %08h", write.data), k);
        if (code == REPAIR_CLEAR_RESULTS) enf_mem_hooks::clear_scan_results(scan[k]);
      end
      NodeRegStoreRemove: begin
        mem[k].store_remove(int'(write.data[4:0]), write.data[11:8]);
        ctx.log_setup($sformatf("store remove %0d", latch - k - 2), latch - k - 2, $sformatf(
                      "STORE_REMOVE %08h", write.data), k);
      end
      default: ;
    endcase
  endfunction

  // an open session runs on the lanes of its grant, clipped by the cap of that cycle
  function void take_grants();
    for (int k = 0; k < int'(node_count); k++) begin
      if (irq.was_granted(k) && mem[k].session_open) mem[k].lanes_granted = irq.grant_lanes[k];
    end
  endfunction

  // scheduler request of the session that an MBIST packet opened at this latch
  function void irq_request(input int k, input longint latch);
    enf_mem_node node = mem[k];
    longint lengths[$];
    if (!node.session_open || node.session_empty || node.session_start != latch) return;
    foreach (node.outcome[i]) lengths.push_back(node.outcome[i].length);
    irq.request_session(k, latch + 1, node.lanes_requested, irq_session_cycles(k), lengths);
  endfunction

  // Shortest time from a grant to its release: the lanes start two cycles after the grant, the
  // longest memory ends with its done pulse 8 cycles after its last operation, and the grant
  // drops 3 cycles after the last done pulse.
  function longint irq_session_cycles(input int k);
    enf_mem_node node = mem[k];
    enf_march_element_t march[$];
    longint operations = 0;
    longint longest = 0;
    march_elements(node.setup, node.session_elements, march);
    foreach (march[e]) operations += march[e].ops.size();
    operations *= $countones(node.setup[7:4]);
    foreach (node.outcome[i]) begin
      enf_mem_desc_t desc = ctx.mem.array(k, node.outcome[i].memory).desc;
      longint total = operations << desc.addr_bits;
      if (total > longest) longest = total;
    end
    return 12 + longest;
  endfunction

  // node interrupt sources after the node's state changed, and the release of an ended session
  function void irq_node(input int k, input longint latch);
    enf_node_status_t status;
    enf_node_status_t known;
    logic [8:0] flags;
    logic [8:0] flags_known;
    mem[k].advance(latch);
    if (irq.request[k] != 0 && irq.release_at[k] == Never && !sched_stop_timed(k) &&
        (!mem[k].session_open || mem[k].session_empty)) begin
      // a stop can come before the grant that the block gave, so the order is then open
      if (irq.grant[k] == 0 && irq.request_cycle[k] + 1 < latch) irq.pointer_known = 1'b0;
      irq.release_session(k);
      irq.regrant(ctx.mem, ctx.fuse_open_until);
      take_grants();
    end
    status = mem[k].status_bits() | scan[k].status_bits();
    known = mem[k].status_care(latch) & scan[k].status_care(latch);
    if (latch < ctx.fuse_open_until) known.unrepairable = 1'b0;
    flags = {lost_at(k, latch), 1'b0, status.capture_overrun, status.stream_error, config_error[k],
             status.scan_fail, status.unrepairable, status.mbist_fail, status.mbist_done};
    flags_known = {1'b1, !mem[k].stop_deferred, known.capture_overrun, known.stream_error, 1'b1,
                   known.scan_fail, known.unrepairable, known.mbist_fail, known.mbist_done};
    if (mem[k].flags_deferred) flags_known[1:0] = 2'b00;
    flags_known &= ~mem[k].irq_open;
    irq.node_status[k] |= mem[k].irq_raise;
    mem[k].irq_raise = '0;
    irq.sample(k, flags, flags_known, mem[k].error_count);
  endfunction

  function void commit(input int k, input longint latch, input longint cycle);
    case (ring_header[31:28])
      OP_CFG: begin
        configure(k, first_words, cycle, $sformatf("%s header %08h", mode_name(ring_header[27:26]),
                                                   ring_header));
        cfg_commit_latch[k] = latch;
        scan[k].config_commit(latch, config_valid[k]);
      end
      OP_MBIST, OP_REPAIR: begin
        enf_mem_hooks::commit(this, k, latch);
        if (ring_header[31:28] == OP_MBIST) irq_request(k, latch);
      end
      OP_STATUS: begin
        if (ring_header[27:26] == DEST_UNICAST && page_select[31]) begin
          lost_clear[k] = latch;
          ctx.log_setup($sformatf("clear_lost %0d", cycle), cycle, "STATUS with clear_lost", k);
        end
      end
      default: ;
    endcase
  endfunction

  function void egress(input longint cycle);
    enf_expect_t entry;
    entry.cycle  = cycle + node_count + 4;
    entry.valid  = 1'b0;
    entry.data   = '0;
    entry.packet = ring_packet;
    entry.index  = ring_index;
    entry.kind   = ring_kind;
    entry.owner  = ring_owner;
    entry.care   = '1;
    if (ring_valid) begin
      if (ring_kind == KIND_HEADER) begin
        egress_return = ring_data[19];
        egress_crc = 0;
        egress_exact = 1'b1;
        egress_source = ring_source;
      end
      if (egress_return && egress_source == SRC_AXIS) begin
        enf_axis_expect_t word;
        word.packet = ring_packet;
        word.kind = ring_kind;
        if (ring_kind == KIND_TRAILER) begin
          word.data = ring_ok ? egress_crc : ~egress_crc;
          word.care = egress_exact ? '1 : '0;
        end else begin
          word.data = ring_data;
          word.care = ring_care;
          if (ring_care != '1) egress_exact = 1'b0;
          egress_crc = enf_dpi_crc32(egress_crc, ring_data);
        end
        axis_expected.push_back(word);
      end else if (egress_return) begin
        entry.valid = 1'b1;
        if (ring_kind == KIND_TRAILER) begin
          // the crc over words that the model cannot fully know is checked by the monitor alone
          entry.data = ring_ok ? egress_crc : ~egress_crc;
          if (!egress_exact) entry.care = '0;
        end else begin
          entry.data = ring_data;
          entry.care = ring_care;
          if (ring_care != '1) egress_exact = 1'b0;
          egress_crc = enf_dpi_crc32(egress_crc, ring_data);
        end
      end
    end
    expected.push_back(entry);
  endfunction

  // returns 1 when the word is done, or 0 with a request to split the world
  function bit step(input longint cycle, input enf_model_input_t in, output enf_fork_t request);
    request.kind = FORK_NONE;
    if (stage == 0) begin
      ingress(cycle, in);
      credit_update(in);
      stage = 1;
    end
    if (last_error_open) begin
      last_error_open = 1'b0;
      request.kind = FORK_LAST_ERROR;
      request.latch_edge = cycle;
      return 1'b0;
    end
    if (node_fork(cycle, request)) return 1'b0;
    nodes(cycle);
    egress(cycle);
    stage = 0;
    return 1'b1;
  endfunction
endclass

class enf_ref_model;
  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;

  enf_model_context ctx;
  enf_model_world worlds[$];
  int unsigned node_count;
  int unsigned world_limit;
  int unsigned world_overflows;

  // input log
  longint base_cycle;
  bit input_valid[$];
  logic [WordWidth-1:0] input_data[$];
  enf_model_input_t other_inputs[longint];
  bit axis_offers[longint];
  enf_axis_expect_t axis_offer_words[longint];
  bit axis_returns[longint];
  bit tap_closes[longint];
  enf_tap_abort_t tap_aborts[$];

  // TAP bridge words pushed and not yet taken, and the port decisions the design broke
  enf_tap_window_t tap_windows[$];
  bit tap_updates[longint];
  enf_tap_host_link tap_link;
  longint unsigned tap_discards_taken;
  longint unsigned tap_discard_grants;
  longint unsigned tap_discard_grants_waited;
  longint unsigned tap_stall_discards;
  longint tap_last_transfer;
  bit tap_free;
  bit tap_mid;
  bit axis_mid;
  int unsigned port_mismatches;
  longint unsigned both_headers;
  longint unsigned both_headers_no_owner;
  longint unsigned tap_words_timed;

  // outcomes that the exact timing rules of the ports decided
  longint unsigned setting_decisions;
  longint unsigned tap_words_exact;
  longint unsigned made_trailer_credits;
  longint unsigned deferred_trailers;
  longint unsigned credit_edge_decisions;
  longint unsigned refused_words;
  longint unsigned discard_held_cycles;
  longint unsigned frame_order_decisions;
  longint unsigned tap_resets_seen;
  longint unsigned tap_resets_at_edge;
  longint unsigned tap_aborts_owned;
  longint unsigned tap_aborts_closed;
  longint unsigned tap_words_cut;
  longint unsigned tap_abort_grants;
  int tap_abort_ids;
  int tap_abort_counted[4];
  longint setting_edge;
  bit setting_lock_valid;
  logic [1:0] setting_lock_owner;
  int unsigned setting_release_time;
  longint tap_first_edge;
  longint next_cycle;
  bit in_reset;
  longint reset_cycle;

  // first cycle that a node-window write still in flight can act in
  longint write_hold;
  int unsigned late_writes;

  function new(input int node_count, input bit enable_axis = 1'b1, input bit enable_compare = 1'b1);
    enf_model_world world;
    this.node_count = node_count;
    ctx = new(node_count, enable_axis, enable_compare);
    world_limit = 64;
    world_overflows = 0;
    world = new(ctx);
    worlds.push_back(world);
    in_reset = 1'b1;
    base_cycle = 0;
    next_cycle = 0;
    reset_cycle = 0;
    write_hold = Never;
    late_writes = 0;
    tap_last_transfer = -1;
    tap_free = 1'b1;
    port_mismatches = 0;
    both_headers = 0;
    both_headers_no_owner = 0;
    tap_words_timed = 0;
    tap_discards_taken = 0;
    tap_discard_grants = 0;
    tap_discard_grants_waited = 0;
    tap_stall_discards = 0;
    setting_decisions = 0;
    tap_words_exact = 0;
    made_trailer_credits = 0;
    deferred_trailers = 0;
    credit_edge_decisions = 0;
    refused_words = 0;
    discard_held_cycles = 0;
    frame_order_decisions = 0;
    tap_resets_seen = 0;
    tap_resets_at_edge = 0;
    tap_aborts_owned = 0;
    tap_aborts_closed = 0;
    tap_words_cut = 0;
    tap_abort_grants = 0;
    tap_abort_ids = 0;
    tap_abort_counted = '{default: 0};
    setting_edge = -1;
    tap_first_edge = -1;
  endfunction

  function int unsigned latency();
    return node_count + 4;
  endfunction

  // everything in flight is lost when the core reset asserts
  function void reset_assert(input longint cycle);
    foreach (worlds[i]) begin
      while (worlds[i].expected.size() != 0 &&
             worlds[i].expected[worlds[i].expected.size()-1].cycle >= cycle) begin
        void'(worlds[i].expected.pop_back());
      end
    end
    in_reset = 1'b1;
    reset_cycle = cycle;
  endfunction

  // release of the core reset at edge 1; the ingress leaves reset after edge 6, so the test port
  // samples its first word at edge 7
  function void reset(input longint cycle, input logic [MaxNodeCount-1:0] power_mask);
    enf_model_world world;
    enf_expect_t kept[$];
    enf_model_world chains_from;
    if (!in_reset) reset_assert(cycle);
    if (worlds.size() != 0) kept = worlds[0].expected;
    chains_from = (worlds.size() != 0) ? worlds[0] : null;
    worlds.delete();
    world = new(ctx);
    world.reset_state(cycle);
    if (chains_from != null) foreach (world.scan[k]) world.scan[k].take_chain(chains_from.scan[k]);
    world.expected = kept;
    worlds.push_back(world);
    ctx.clear_events();
    ctx.power_init  = power_mask;
    ctx.enable_init = '1;
    if (ctx.fuse != null) ctx.fuse.model = this;
    ctx.log_setup($sformatf("reset %0d", cycle), cycle, "core reset", -1);
    in_reset   = 1'b0;
    base_cycle = cycle + 6;
    next_cycle = base_cycle;
    input_valid.delete();
    input_data.delete();
    other_inputs.delete();
    axis_offers.delete();
    axis_offer_words.delete();
    axis_returns.delete();
    tap_closes.delete();
    tap_aborts.delete();
    tap_windows.delete();
    tap_free = 1'b1;
    tap_mid = 1'b0;
    axis_mid = 1'b0;
    ctx.node_writes.delete();
    write_hold = Never;
  endfunction

  function enf_model_input_t no_input();
    enf_model_input_t in;
    in.tp_valid = 1'b0;
    in.tp_data = '0;
    in.other_valid = 1'b0;
    in.other_data = '0;
    in.other_last = 1'b0;
    in.other_source = SRC_TEST_PORT;
    in.axis_offered = 1'b0;
    in.tap_close = 1'b0;
    in.tap_stale = 1'b0;
    in.axis_data = '0;
    in.axis_last = 1'b0;
    in.tap_may = 1'b0;
    in.tap_must = 1'b0;
    in.tap_free = 1'b0;
    in.tap_header = 1'b0;
    in.axis_header = 1'b0;
    in.credit_returned = 1'b0;
    return in;
  endfunction

  // a word that the TAP bridge or the AXI4-Stream port transferred into the ingress at an edge
  function void foreign_input(input longint cycle, input logic [WordWidth-1:0] data,
                              input bit last, input enf_source_e source);
    enf_model_input_t word;
    if (in_reset || cycle < base_cycle) return;
    word = no_input();
    word.other_valid = 1'b1;
    word.other_data = data;
    word.other_last = last;
    word.other_source = source;
    other_inputs[cycle] = word;
    if (input_end() <= cycle) input_cycle(cycle, 1'b0, '0);
  endfunction

  // axis_in_tvalid high at an edge, which keeps an owning AXI4-Stream port from being idle
  function void axis_offer(input longint cycle, input logic [WordWidth-1:0] data = '0,
                           input bit last = 1'b0);
    enf_axis_expect_t word;
    word.data = data;
    word.care = '1;
    word.packet = -1;
    word.kind = int'(last);
    axis_offers[cycle] = 1'b1;
    axis_offer_words[cycle] = word;
  endfunction

  // a word taken on axis_out at an edge returns its credit
  function void axis_return(input longint cycle);
    axis_returns[cycle] = 1'b1;
  endfunction

  // Edge E, the first clk edge after the Update-DR edge, samples the new write pointer, and the
  // word transfers at E+3 when the ingress is ready. An Update-DR edge at the time of a clk edge
  // lies in that edge's sampling window, so either of the two edges can be E. The Update-DR
  // comes offset time units after clk edge reference_edge.
  function enf_tap_window_t tap_push_edges(input longint reference_edge, input longint offset,
                                           input longint period);
    enf_tap_window_t window;
    window.latest = reference_edge + offset / period + 4;
    window.earliest = (offset % period == 0) ? window.latest - 1 : window.latest;
    window.cut_by = Never;
    window.data = '0;
    window.last = 1'b0;
    window.update_time = -1;
    return window;
  endfunction

  // a word that waited behind another is offered from the edge at which that word transfers
  function void tap_offer_window(input longint cycle, ref enf_model_input_t in);
    longint earliest = tap_windows[0].earliest;
    longint latest = tap_windows[0].latest;
    if (tap_last_transfer + 1 > earliest) earliest = tap_last_transfer + 1;
    if (tap_last_transfer + 1 > latest) latest = tap_last_transfer + 1;
    in.tap_may = cycle >= earliest;
    in.tap_must = cycle >= latest;
    tap_first_edge = earliest == latest ? earliest : -1;
  endfunction

  // a word that Update-DR pushed, with the time of that edge
  function void tap_pushed(input longint reference_edge, input longint offset, input longint period,
                           input logic [WordWidth-1:0] data, input bit last,
                           input longint update_time);
    enf_tap_window_t window;
    if (in_reset) return;
    window = tap_push_edges(reference_edge, offset, period);
    window.data = data;
    window.last = last;
    window.update_time = update_time;
    tap_windows.push_back(window);
    tap_updates[update_time] = 1'b1;
    tap_free = 1'b0;
  endfunction

  // whether the model holds the word of an Update-DR, which it then takes itself when discarded
  function bit tap_update_known(input longint update_time);
    return tap_updates.exists(update_time);
  endfunction

  // Whether a TAP header offered in a cycle could be granted, from the owner after the cycle
  // before and the lock in force in the cycle. Used for words that the model does not hold.
  function bit tap_grant_possible(input longint cycle);
    bit lock_valid = ctx.lock_valid;
    logic [1:0] lock_owner = ctx.lock_owner;
    logic [WordWidth-1:0] data;
    if (worlds.size() == 0) return 1'b0;
    if (worlds[0].owner == OWNER_TAP) return 1'b1;
    if (worlds[0].owner != OWNER_NONE) return 1'b0;
    foreach (ctx.settings[i]) begin
      if (!ctx.settings[i].is_lock || ctx.settings[i].edge_number > cycle) continue;
      lock_valid = ctx.settings[i].lock_valid;
      lock_owner = ctx.settings[i].lock_owner;
    end
    if (input_at(cycle, data) && (!lock_valid || lock_owner == OWNER_TEST_PORT)) return 1'b0;
    return !lock_valid || lock_owner == OWNER_TAP;
  endfunction

  // The first waiting TAP word, when the ingress discards it in this cycle, is taken here at its
  // first offer, because node 0 never shows it. A word that waited for a grant is exact, and one
  // taken at the later of two possible offer edges may have left at the earlier.
  function void tap_discard_input(input longint cycle, ref enf_model_input_t in);
    enf_tap_window_t window;
    longint early;
    longint late;
    bit granted;

    // a word that node 0 shows must not be one that the ingress discards
    if (in.other_valid && in.other_source == SRC_TAP) begin
      foreach (worlds[i]) begin
        if (worlds[i].tap_word_discarded(cycle, in, in.other_data)) begin
          worlds[i].port_fault(cycle, "TAP bridge word at node 0 that the ingress discards");
        end
      end
      return;
    end
    if (in.other_valid || in.tap_free || !in.tap_must || tap_windows.size() == 0) return;
    if (worlds.size() == 0) return;
    if (in.tap_stale && cycle >= worlds[0].tap_abort - 1) return;
    window = tap_windows[0];
    if (!worlds[0].tap_word_discarded(cycle, in, window.data)) return;
    granted = worlds[0].owner == OWNER_NONE;
    late = window.latest > tap_last_transfer + 1 ? window.latest : tap_last_transfer + 1;
    early = window.earliest > tap_last_transfer + 1 ? window.earliest : tap_last_transfer + 1;
    if (cycle != late) early = cycle;
    in.other_valid  = 1'b1;
    in.other_data   = window.data;
    in.other_last   = window.last;
    in.other_source = SRC_TAP;
    tap_discards_taken++;
    if (granted) tap_discard_grants++;
    if (granted && cycle != late) tap_discard_grants_waited++;
    if (worlds[0].discarding && header_error(worlds[0].header, node_count) == ERR_NONE) begin
      tap_stall_discards++;
    end
    if (ctx.trace) begin
      $display("model: discarded TAP word %08h taken at edge %0d", window.data, cycle);
    end
    if (tap_link != null) tap_link.tap_discarded(cycle, early, window);
  endfunction

  // The words still in the FIFO at a TCK reset are lost with it once the last abort cycle of
  // the reset has passed.
  function void tap_forget();
    if (tap_aborts.size() == 0) return;
    foreach (tap_windows[i]) begin
      if (tap_windows[i].cut_by == Never) tap_windows[i].cut_by = tap_aborts[$].latest;
    end
  endfunction

  // first transfer edge that a CONTROL or RELEASE_TIME write completing at an edge governs
  function longint setting_effect_edge(input longint complete_edge);
    return complete_edge + 1;
  endfunction

  function void lock_at(input longint edge_number, input bit valid, input logic [1:0] owner);
    enf_setting_t setting;
    setting.edge_number = setting_effect_edge(edge_number);
    setting.is_lock = 1'b1;
    setting.lock_valid = valid;
    setting.lock_owner = owner;
    setting.release_time = 0;
    ctx.settings.push_back(setting);
  endfunction

  function void release_time_at(input longint edge_number, input int unsigned value);
    enf_setting_t setting;
    setting.edge_number = setting_effect_edge(edge_number);
    setting.is_lock = 1'b0;
    setting.lock_valid = 1'b0;
    setting.lock_owner = '0;
    setting.release_time = value;
    ctx.settings.push_back(setting);
  endfunction

  function void port_inputs(input longint cycle, ref enf_model_input_t in);
    // a build without the AXI4-Stream port never grants it
    if (!ctx.enable_axis) in.axis_offered = 1'b0;
    tap_first_edge = -1;
    if (ctx.settings.size() != 0 && ctx.settings[0].edge_number <= cycle) begin
      setting_edge = cycle;
      setting_lock_valid = ctx.lock_valid;
      setting_lock_owner = ctx.lock_owner;
      setting_release_time = ctx.release_time;
    end
    while (ctx.settings.size() != 0 && ctx.settings[0].edge_number <= cycle) begin
      enf_setting_t setting = ctx.settings.pop_front();
      if (setting.is_lock) begin
        ctx.lock_valid = setting.lock_valid;
        ctx.lock_owner = setting.lock_owner;
      end else begin
        ctx.release_time = setting.release_time;
      end
    end
    if (axis_offer_words.exists(cycle)) begin
      in.axis_data = axis_offer_words[cycle].data;
      in.axis_last = axis_offer_words[cycle].kind != 0;
    end
    in.axis_header = in.axis_offered && !axis_mid;
    in.credit_returned = axis_returns.exists(cycle - 1);
    in.tap_free = tap_free;
    in.tap_stale = !tap_free && tap_windows.size() != 0 && tap_aborts.size() != 0 &&
        tap_aborts[0].assigned && tap_windows[0].cut_by == tap_aborts[0].latest;
    if (tap_free) begin
      in.tap_may = 1'b1;
    end else if (tap_windows.size() != 0) begin
      tap_offer_window(cycle, in);
    end
    in.tap_header = in.tap_must && !tap_mid;
    if (in.tap_header && in.axis_header) begin
      both_headers++;
      if (worlds.size() != 0 && worlds[0].owner == OWNER_NONE && !in.tp_valid &&
          (!ctx.lock_valid || ctx.lock_owner == OWNER_TAP || ctx.lock_owner == OWNER_AXIS)) begin
        both_headers_no_owner++;
      end
    end
  endfunction

  // A CONTROL or RELEASE_TIME write decided an outcome when the grant or the release of its
  // effect edge, or of the edge before, comes out otherwise under the setting it replaced or
  // under the one that follows.
  function void count_setting_decision(input longint cycle, input enf_model_input_t in);
    bit lock_valid = ctx.lock_valid;
    logic [1:0] lock_owner = ctx.lock_owner;
    int unsigned release_time = ctx.release_time;
    enf_model_world world;
    if (worlds.size() == 0) return;
    world = worlds[0];
    if (setting_edge == cycle) begin
      lock_valid = setting_lock_valid;
      lock_owner = setting_lock_owner;
      release_time = setting_release_time;
    end else begin
      bit upcoming = 1'b0;
      foreach (ctx.settings[i]) begin
        if (ctx.settings[i].edge_number != cycle + 1) continue;
        upcoming = 1'b1;
        if (ctx.settings[i].is_lock) begin
          lock_valid = ctx.settings[i].lock_valid;
          lock_owner = ctx.settings[i].lock_owner;
        end else begin
          release_time = ctx.settings[i].release_time;
        end
      end
      if (!upcoming) return;
    end
    if (world.grant_under(in, lock_valid, lock_owner) !=
        world.grant_under(in, ctx.lock_valid, ctx.lock_owner) ||
        world.releases_under(in, release_time) != world.releases_under(in, ctx.release_time)) begin
      setting_decisions++;
      if (ctx.trace) $display("model: setting decided the ports at edge %0d", cycle);
    end
  endfunction

  // the design's transfers of the cycle move the port queues on
  function void port_transfers(input longint cycle, input enf_model_input_t in);
    if (in.other_valid && in.other_source == SRC_TAP) begin
      if (tap_windows.size() != 0) void'(tap_windows.pop_front());
      tap_last_transfer = cycle;
      tap_mid = !in.other_last;
      if (!in.tap_free) tap_words_timed++;
      if (!in.tap_free && cycle == tap_first_edge) tap_words_exact++;
    end
    if (in.other_valid && in.other_source == SRC_AXIS) axis_mid = !in.other_last;

    // the words of the FIFO are gone once every world has passed the abort
    if (tap_aborts.size() != 0 && tap_aborts[0].assigned && cycle >= tap_aborts[0].latest) begin
      while (tap_windows.size() != 0 && tap_windows[0].cut_by <= cycle) begin
        enf_tap_window_t lost = tap_windows.pop_front();
        if (tap_link != null) tap_link.tap_lost(lost);
      end
      tap_mid = 1'b0;
      void'(tap_aborts.pop_front());
    end
  endfunction

  // Each world takes the abort cycle of a TCK reset one cycle ahead, because edge e+1 already
  // frees the TAP bridge from offering its word. A flag that rose at a clk edge gives two
  // worlds, one for each edge that can sample it first.
  function void tap_abort_worlds(input longint cycle);
    enf_model_world forked[$];
    if (tap_aborts.size() == 0 || tap_aborts[0].assigned) return;
    if (cycle < tap_aborts[0].earliest - 1) return;
    if (cycle > tap_aborts[0].earliest - 1) begin
      port_mismatches++;
      $display("MODEL ERROR TCK reset with abort cycle %0d reported after cycle %0d was processed",
               tap_aborts[0].earliest, cycle - 1);
    end
    tap_aborts[0].assigned = 1'b1;
    tap_abort_ids++;
    foreach (worlds[i]) begin
      worlds[i].tap_abort = tap_aborts[0].earliest;
      worlds[i].tap_abort_id = tap_abort_ids;
      if (tap_aborts[0].latest != tap_aborts[0].earliest) begin
        enf_model_world other = worlds[i].clone();
        other.tap_abort = tap_aborts[0].latest;
        other.choices = {other.choices, $sformatf(" TAP_ABORT@%0d", other.tap_abort)};
        worlds[i].choices = {worlds[i].choices, $sformatf(" TAP_ABORT@%0d", worlds[i].tap_abort)};
        forked.push_back(other);
      end
    end
    foreach (forked[i]) worlds.push_back(forked[i]);
  endfunction

  // each abort counts once, whichever of its worlds shows the case
  function longint unsigned abort_counts(input int kind, input bit seen);
    if (!seen || tap_abort_counted[kind] == worlds[0].tap_abort_id) return 0;
    tap_abort_counted[kind] = worlds[0].tap_abort_id;
    return 1;
  endfunction

  // worlds that broke no port rule are kept; when none is left the first break is reported
  function void port_verdict(input longint cycle);
    enf_model_world kept[$];
    foreach (worlds[i]) if (worlds[i].port_mismatch == "") kept.push_back(worlds[i]);
    if (kept.size() != 0) begin
      worlds = kept;
      return;
    end
    port_mismatches++;
    if (port_mismatches <= 20) begin
      enf_model_world world = worlds[0];
      $display("PORT MISMATCH %0d %s", port_mismatches, world.port_mismatch);
      $display("  owner %s, lock %0b to %0d, release time %0d, credits %0d, TAP words waiting %0d%s",
               world.owner.name(), ctx.lock_valid, ctx.lock_owner, ctx.release_time, world.credits,
               tap_windows.size(), tap_windows.size() != 0 ? $sformatf(
               " (first offered from edge %0d to %0d)", tap_windows[0].earliest,
               tap_windows[0].latest) : "");
    end
    foreach (worlds[i]) worlds[i].port_mismatch = "";
  endfunction

  // the ingress closed a TAP bridge packet that the host did not end
  function void tap_close(input longint cycle);
    tap_closes[cycle] = 1'b1;
    if (input_end() <= cycle) input_cycle(cycle, 1'b0, '0);
  endfunction

  // A TCK reset whose Test-Logic-Reset flag rose offset time units after clk edge
  // reference_edge. Edge e is the first edge after the rise, or either the edge of the rise or
  // the next when the flag rose at an edge, and the abort acts in cycle e+2.
  function void tap_reset_seen(input longint reference_edge, input longint offset,
                               input longint period);
    enf_tap_abort_t abort;
    if (in_reset) return;
    abort.latest = reference_edge + offset / period + 3;
    abort.earliest = (offset % period == 0) ? abort.latest - 1 : abort.latest;
    abort.assigned = 1'b0;
    tap_aborts.push_back(abort);
    tap_resets_seen++;
    if (abort.earliest != abort.latest) tap_resets_at_edge++;
    tap_forget();
  endfunction

  // results_lost cleared through node register INFO
  function void clear_lost(input int node, input longint edge_number);
    foreach (worlds[i]) worlds[i].lost_clear[node] = edge_number;
    ctx.log_setup($sformatf("clear_lost apb %0d %0d", edge_number, node), edge_number,
                  "INFO results_lost cleared", node);
  endfunction

  function void clear_errors_at(input longint edge_number);
    ctx.error_clears.push_back(edge_number);
  endfunction

  function void power_event(input longint cycle, input int node, input bit value);
    if (node < 0 || node >= int'(node_count)) return;
    ctx.add_event(cycle, node, 1'b1, value);
    ctx.log_setup($sformatf("power %0d %0d", cycle, node), cycle, $sformatf(
                  "node_power_on[%0d] <= %0d sampled at edge %0d", node, value, cycle), node, 1'b1);
  endfunction

  function void enable_event(input longint cycle, input int node, input bit value);
    if (node < 0 || node >= int'(node_count)) return;
    ctx.add_event(cycle, node, 1'b0, value);
    ctx.log_setup($sformatf("enable %0d %0d", cycle, node), cycle, $sformatf(
                  "regs_node_enable[%0d] <= %0d sampled at edge %0d", node, value, cycle), node,
                  1'b1);
  endfunction

  function void set_block_status(input logic [WordWidth-1:0] fuse_status,
                                 input logic [WordWidth-1:0] sched_status);
    ctx.fuse_status  = fuse_status;
    ctx.sched_status = sched_status;
  endfunction

  function void input_cycle(input longint cycle, input bit valid, input logic [WordWidth-1:0] data);
    longint offset;
    if (in_reset || cycle < base_cycle) return;
    if (ctx.trace && valid) $display("model: input %08h at cycle %0d", data, cycle);
    offset = cycle - base_cycle;
    while (longint'(input_valid.size()) < offset) begin
      input_valid.push_back(1'b0);
      input_data.push_back('0);
    end
    if (longint'(input_valid.size()) == offset) begin
      input_valid.push_back(valid);
      input_data.push_back(valid ? data : '0);
    end else begin
      input_valid[offset] = valid;
      input_data[offset]  = valid ? data : '0;
    end
  endfunction

  function bit input_at(input longint cycle, output logic [WordWidth-1:0] data);
    longint offset = cycle - base_cycle;
    data = '0;
    if (offset < 0 || offset >= longint'(input_valid.size())) return 1'b0;
    data = input_data[offset];
    return input_valid[offset];
  endfunction

  function longint input_end();
    return base_cycle + longint'(input_valid.size());
  endfunction

  function void process(input longint cycle);
    enf_model_world pending[$];
    enf_model_world done[$];
    enf_model_input_t in;
    logic [WordWidth-1:0] data;
    bit valid;
    if (tap_link != null) tap_link.before_cycle(cycle);
    valid = input_at(cycle, data);
    in = other_inputs.exists(cycle) ? other_inputs[cycle] : no_input();
    in.tp_valid = valid;
    in.tp_data = data;
    in.axis_offered = axis_offers.exists(cycle);
    in.tap_close = tap_closes.exists(cycle);
    tap_abort_worlds(cycle);
    port_inputs(cycle, in);
    tap_discard_input(cycle, in);
    count_setting_decision(cycle, in);

    // the owner's word that a credit pulse of the decision cycle must not admit
    if (worlds.size() != 0 && worlds[0].owner == OWNER_AXIS && in.axis_offered &&
        in.credit_returned && !worlds[0].credit_held() && !worlds[0].stall_trailer_waits &&
        worlds[0].axis_needs_credit(in)) begin
      credit_edge_decisions++;
    end
    pending = worlds;
    while (pending.size() != 0) begin
      enf_model_world world = pending.pop_front();
      enf_fork_t request;
      if (world.step(cycle, in, request)) begin
        done.push_back(world);
      end else begin
        enf_model_world other = world.clone();
        world.decide(request, 0);
        other.decide(request, 1);
        pending.push_back(world);
        pending.push_back(other);
      end
    end
    worlds = done;
    if (worlds.size() != 0 && worlds[0].ring_made && worlds[0].spends_credit()) begin
      made_trailer_credits++;
      if (worlds[0].deferred_trailer) deferred_trailers++;
    end
    if (worlds.size() != 0) begin
      refused_words += longint'(worlds[0].refused_word);
      discard_held_cycles += longint'(worlds[0].discard_held);
      frame_order_decisions += longint'(worlds[0].frame_order);
      tap_aborts_owned += abort_counts(0, worlds[0].abort_acted);
      tap_aborts_closed += abort_counts(1, worlds[0].abort_closed);
      tap_words_cut += abort_counts(2, worlds[0].abort_cut);
      tap_abort_grants += abort_counts(3, worlds[0].abort_grant);
    end
    port_verdict(cycle);
    port_transfers(cycle, in);
    merge(cycle);
  endfunction

  function void merge(input longint cycle);
    enf_model_world kept[$];
    if (worlds.size() < 2) return;
    foreach (worlds[i]) begin
      bit duplicate = 1'b0;
      foreach (kept[j]) begin
        if (kept[j].same_as(worlds[i], cycle)) begin
          duplicate = 1'b1;
          break;
        end
      end
      if (!duplicate) kept.push_back(worlds[i]);
    end
    if (kept.size() > world_limit) begin
      world_overflows++;
      $display("MODEL ERROR cycle=%0d %0d candidate outcomes exceed the limit of %0d", cycle,
               kept.size(), world_limit);
      while (kept.size() > world_limit) void'(kept.pop_back());
    end
    worlds = kept;
  endfunction

  // every input whose output is due by this cycle
  function void advance_to(input longint output_cycle);
    if (in_reset) return;
    if (next_cycle + longint'(latency()) > output_cycle) return;
    while (next_cycle + longint'(latency()) <= output_cycle && next_cycle < write_hold) begin
      process(next_cycle);
      ctx.node_writes.delete(next_cycle);
      next_cycle++;
    end
    if (ctx.fuse != null) ctx.fuse.refresh();
  endfunction

  // A node-window write whose first access cycle has passed enters the control ring in the
  // next cycle at the earliest, so no cycle from then on is processed until it completes.
  function void write_started(input longint first_access);
    if (in_reset) return;
    write_hold = first_access + 1;
  endfunction

  function void write_ended();
    write_hold = Never;
  endfunction

  // A node-window write that its node answered without the error bit, with the cycle in which it
  // entered the control ring. It acts at node k in cycle + k + 1 as a data-ring word sampled in
  // that cycle would, and the response is what tells whether a partition register took it.
  function void node_write(input longint cycle, input int node, input int unsigned register,
                           input logic [WordWidth-1:0] data);
    enf_node_write_t write;
    enf_node_write_t writes[$];
    write_hold = Never;
    if (in_reset || cycle < base_cycle || node >= int'(node_count)) return;
    if (!(register inside {[NodeRegCfgStage0 : NodeRegStoreRemove]})) return;
    if (cycle < next_cycle) begin
      late_writes++;
      $display("MODEL ERROR node %0d register %02h write of cycle %0d came after cycle %0d was processed",
               node, register, cycle, next_cycle - 1);
      return;
    end
    write.node = node;
    write.register = register;
    write.data = data;
    if (ctx.node_writes.exists(cycle)) writes = ctx.node_writes[cycle];
    writes.push_back(write);
    ctx.node_writes[cycle] = writes;
    ctx.log_setup($sformatf("apb %0d %0d %0d", cycle, node, register), cycle, $sformatf(
                  "node register %02h <= %08h through the node window", register, data), node);
  endfunction

  function void drain();
    if (in_reset) return;
    while (next_cycle < input_end()) begin
      process(next_cycle);
      next_cycle++;
    end
  endfunction

  // expected word of every candidate world for one output cycle, consumed
  function void take_expected(input longint cycle, ref enf_expect_t entries[$],
                              ref enf_expect_t missed[$]);
    entries.delete();
    foreach (worlds[i]) begin
      enf_expect_t entry;
      while (worlds[i].expected.size() != 0 && worlds[i].expected[0].cycle < cycle) begin
        if (i == 0 && worlds[i].expected[0].valid) missed.push_back(worlds[i].expected[0]);
        void'(worlds[i].expected.pop_front());
      end
      if (worlds[i].expected.size() != 0 && worlds[i].expected[0].cycle == cycle) begin
        entry = worlds[i].expected.pop_front();
      end else begin
        entry.cycle  = cycle;
        entry.valid  = 1'b0;
        entry.data   = '0;
        entry.packet = -1;
        entry.index  = -1;
        entry.kind   = KIND_NONE;
        entry.owner  = OwnerNone;
        entry.care   = '1;
      end
      entries.push_back(entry);
    end
  endfunction

  function void keep_worlds(input bit keep[$]);
    enf_model_world kept[$];
    foreach (worlds[i]) if (keep[i]) kept.push_back(worlds[i]);
    if (ctx.trace && kept.size() != 0 && kept.size() < worlds.size()) begin
      foreach (kept[i]) $display("model: outcome kept:%s", kept[i].choices);
    end
    if (kept.size() != 0) worlds = kept;
  endfunction

  function int unsigned pending_valid(ref enf_expect_t left[$]);
    left.delete();
    if (worlds.size() == 0) return 0;
    foreach (worlds[0].expected[i])
    if (worlds[0].expected[i].valid) left.push_back(worlds[0].expected[i]);
    return left.size();
  endfunction

  // page 0 and the controller frame as the first candidate outcome holds them now
  function void node_page0(input int node, ref logic [WordWidth-1:0] words[$]);
    enf_model_world world = worlds[0];
    logic [WordWidth-1:0] saved;
    words.delete();
    saved = world.page_select;
    world.page_select = '0;
    for (int index = 1; index <= 16; index++) begin
      words.push_back(world.page_word(node, index, world.lost_at(node, next_cycle + node + 2)));
    end
    world.page_select = saved;
  endfunction

  // a session that the test has seen end, in every candidate outcome
  function void mem_session_end(input int node);
    irq_sync();
    foreach (worlds[i]) begin
      worlds[i].mem[node].end_session();
      worlds[i].irq_node(node, next_cycle + node + 2);
    end
    ctx.session_closed();
    if (ctx.fuse != null) ctx.fuse.refresh();
  endfunction

  // Sessions that the test saw end in one poll. The granted ones are released first, so that a
  // session granted after such a release takes its lanes from the cap of its own grant.
  function void mem_sessions_end(input logic [MaxNodeCount-1:0] nodes);
    logic [MaxNodeCount-1:0] left = nodes;
    irq_sync();
    while (left != '0) begin
      int chosen = -1;
      for (int k = 0; k < int'(node_count) && chosen < 0; k++) begin
        if (left[k] && worlds[0].irq.was_granted(k)) chosen = k;
      end
      for (int k = 0; k < int'(node_count) && chosen < 0; k++) if (left[k]) chosen = k;
      if (chosen < 0) break;
      mem_session_end(chosen);
      left[chosen] = 1'b0;
    end
  endfunction

  // scheduler and interrupt sources brought up to the inputs processed so far
  function void irq_sync();
    foreach (worlds[i]) begin
      worlds[i].sched_advance(next_cycle + 2);
      worlds[i].take_grants();
      for (int k = 0; k < int'(node_count); k++) worlds[i].irq_node(k, next_cycle + k + 2);
    end
  endfunction

  // node register IRQ_STATUS, with the bits whose source the model cannot know yet left open
  function void node_irq(input int node, output logic [8:0] status, output logic [8:0] care);
    irq_sync();
    status = worlds[0].irq.node_status[node];
    care = ~worlds[0].irq.node_open[node];
  endfunction

  function void node_irq_clear(input int node, input logic [8:0] mask);
    irq_sync();
    foreach (worlds[i]) begin
      worlds[i].irq.node_clear(node, mask);
      worlds[i].mem[node].irq_open &= ~mask;
    end
  endfunction

  // node register CFG_STAGE0 to CFG_STAGE2, cleared by a power-off that no word has passed yet
  function logic [WordWidth-1:0] cfg_stage(input int node, input int word);
    enf_model_world world = worlds[0];
    bit powered_off;
    longint power_edge;
    void'(world.went_off(node, next_cycle + node + 2, powered_off, power_edge));
    return powered_off ? '0 : world.cfg_stage[node][word];
  endfunction

  // block interrupt bit 4
  function bit bist_idle();
    irq_sync();
    return worlds[0].irq.bist_idle;
  endfunction

  function void bist_idle_clear();
    irq_sync();
    foreach (worlds[i]) worlds[i].irq.bist_idle = 1'b0;
  endfunction

  function void bist_status(output logic [WordWidth-1:0] word, output logic [WordWidth-1:0] care);
    irq_sync();
    worlds[0].irq.bist_status(word, care);
  endfunction

  // a COMMAND write that completed at this edge
  function void command_write(input longint cycle, input logic [WordWidth-1:0] data);
    irq_sync();
    ctx.command_write(cycle, data);
  endfunction

  // BIST_STATUS as an APB read in that cycle returns it, for a cycle whose requests the model
  // has seen
  function void bist_status_at(input longint cycle, output logic [WordWidth-1:0] word,
                               output logic [WordWidth-1:0] care);
    irq_sync();
    if (cycle > next_cycle + 2) begin
      worlds[0].irq.bist_status(word, care);
      return;
    end
    worlds[0].bist_status_word(cycle, word, care);
  endfunction

  function enf_mem_node mem_node(input int node);
    return worlds[0].mem[node];
  endfunction

  function void controller_page0(ref logic [WordWidth-1:0] words[$]);
    enf_model_world world = worlds[0];
    logic [WordWidth-1:0] saved;
    words.delete();
    saved = world.page_select;
    world.page_select = '0;
    for (int index = 1; index <= 16; index++) words.push_back(world.controller_word(index));
    world.page_select = saved;
  endfunction

  function enf_packet_record record(input longint header_cycle);
    if (ctx.records.exists(header_cycle)) return ctx.records[header_cycle];
    return null;
  endfunction

  // words as sent on the test port for one packet
  function void sent_words(input longint header_cycle, ref logic [WordWidth-1:0] words[$]);
    enf_packet_record entry;
    logic [WordWidth-1:0] data;
    longint last;
    int unsigned total;
    words.delete();
    entry = record(header_cycle);
    if (entry == null) return;
    // a packet still on its way ends where its length says
    last = entry.last_cycle;
    total = (entry.error >= ERR_OPCODE && entry.error <= ERR_STATUS_NORET) ?
        int'(last - header_cycle) + 1 : int'(entry.header[15:0]) + 2;
    if (last == header_cycle && total > 1) last = input_end() - 1;
    for (longint cycle = header_cycle; cycle <= last && words.size() < total; cycle++) begin
      if (input_at(cycle, data)) words.push_back(data);
    end
  endfunction
endclass

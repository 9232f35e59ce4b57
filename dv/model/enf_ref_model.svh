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

typedef enum int {
  FORK_NONE,
  FORK_AVAIL
} enf_fork_kind_e;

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

  enf_node_event_t events[$];
  enf_id_list node_events[];

  enf_packet_record records[longint];
  enf_setup_entry setup[$];
  int setup_index[string];
  longint case_cycle[$];
  int case_ids[$];
  string case_names[$];
  bit trace;
  enf_scan_context scan;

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
  enf_model_context ctx;
  int unsigned node_count;

  // node partition state
  logic [WordWidth-1:0] cfg_slice[];
  logic [WordWidth-1:0] cfg_chain[];
  logic [WordWidth-1:0] cfg_capture[];
  bit config_valid[];
  bit config_error[];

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
  int unsigned release_count;
  logic [CounterWidth-1:0] header_errors;
  logic [CounterWidth-1:0] crc_errors;
  logic [CounterWidth-1:0] truncations;
  logic [CounterWidth-1:0] ownership_errors;
  logic [CounterWidth-1:0] framing_errors;
  logic [3:0] last_code;
  logic [WordWidth-1:0] last_header;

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

  // egress
  bit egress_return;
  int unsigned egress_crc;

  // scan hosts, and bits of the ring word that the model cannot know
  enf_scan_node scan[];
  logic [WordWidth-1:0] ring_care;
  bit egress_exact;

  enf_expect_t expected[$];
  string choices;

  function new(input enf_model_context ctx);
    this.ctx = ctx;
    node_count = ctx.node_count;
    cfg_slice = new[node_count];
    cfg_chain = new[node_count];
    cfg_capture = new[node_count];
    config_valid = new[node_count];
    config_error = new[node_count];
    node_packet = new[node_count];
    node_time = new[node_count];
    lost_clear = new[node_count];
    scan = new[node_count];
    foreach (scan[k]) scan[k] = new(k);
    reset_state(0);
  endfunction

  function void reset_state(input longint cycle);
    for (int k = 0; k < int'(node_count); k++) begin
      reset_partition(k);
      node_packet[k] = NODE_IDLE;
      node_time[k]   = cycle;
      lost_clear[k]  = cycle;
    end
    avail_low.delete();
    avail_high.delete();
    in_packet = 1'b0;
    discarding = 1'b0;
    header = '0;
    remaining = 0;
    payload_index = 0;
    crc = 0;
    idle_count = 0;
    header_cycle = -1;
    page_select = '0;
    first_words = '{default: '0};
    owner = OWNER_NONE;
    release_count = 0;
    header_errors = '0;
    crc_errors = '0;
    truncations = '0;
    ownership_errors = '0;
    framing_errors = '0;
    last_code = '0;
    last_header = '0;
    stage = 0;
    ring_valid = 1'b0;
    egress_return = 1'b0;
    egress_crc = 0;
    expected.delete();
  endfunction

  function void reset_partition(input int k);
    cfg_slice[k] = '0;
    cfg_chain[k] = '0;
    cfg_capture[k] = '0;
    config_valid[k] = 1'b0;
    config_error[k] = 1'b0;
    scan[k].reset_partition();
  endfunction

  function enf_model_world clone();
    enf_model_world other = new(ctx);
    other.cfg_slice = cfg_slice;
    other.cfg_chain = cfg_chain;
    other.cfg_capture = cfg_capture;
    other.config_valid = config_valid;
    other.config_error = config_error;
    other.node_packet = node_packet;
    other.node_time = node_time;
    other.lost_clear = lost_clear;
    other.avail_low = avail_low;
    other.avail_high = avail_high;
    other.in_packet = in_packet;
    other.discarding = discarding;
    other.header = header;
    other.remaining = remaining;
    other.payload_index = payload_index;
    other.crc = crc;
    other.idle_count = idle_count;
    other.header_cycle = header_cycle;
    other.page_select = page_select;
    other.first_words = first_words;
    other.owner = owner;
    other.release_count = release_count;
    other.header_errors = header_errors;
    other.crc_errors = crc_errors;
    other.truncations = truncations;
    other.ownership_errors = ownership_errors;
    other.framing_errors = framing_errors;
    other.last_code = last_code;
    other.last_header = last_header;
    other.stage = stage;
    other.ring_valid = ring_valid;
    other.ring_kind = ring_kind;
    other.ring_ok = ring_ok;
    other.ring_data = ring_data;
    other.ring_header = ring_header;
    other.ring_index = ring_index;
    other.ring_packet = ring_packet;
    other.ring_owner = ring_owner;
    other.egress_return = egress_return;
    other.egress_crc = egress_crc;
    other.expected = expected;
    other.choices = choices;
    foreach (scan[k]) other.scan[k] = scan[k].copy();
    other.ring_care = ring_care;
    other.egress_exact = egress_exact;
    return other;
  endfunction

  // state comparison for merging candidate worlds, choices of closed windows excluded
  function bit same_as(input enf_model_world other, input longint cycle);
    for (int k = 0; k < int'(node_count); k++) begin
      if (cfg_slice[k] != other.cfg_slice[k] || cfg_chain[k] != other.cfg_chain[k] ||
          cfg_capture[k] != other.cfg_capture[k] || config_valid[k] != other.config_valid[k] ||
          config_error[k] != other.config_error[k] || node_packet[k] != other.node_packet[k] ||
          lost_clear[k] != other.lost_clear[k]) begin
        return 1'b0;
      end
    end
    if (!same_choices(other, cycle) || !other.same_choices(this, cycle)) return 1'b0;
    if (in_packet != other.in_packet || discarding != other.discarding ||
        header != other.header || remaining != other.remaining ||
        payload_index != other.payload_index || crc != other.crc ||
        idle_count != other.idle_count || header_cycle != other.header_cycle || page_select != other.page_select ||
        first_words != other.first_words || owner != other.owner ||
        release_count != other.release_count || header_errors != other.header_errors ||
        crc_errors != other.crc_errors || truncations != other.truncations ||
        ownership_errors != other.ownership_errors || framing_errors != other.framing_errors ||
        last_code != other.last_code || last_header != other.last_header ||
        stage != other.stage || egress_return != other.egress_return ||
        egress_crc != other.egress_crc) begin
      return 1'b0;
    end
    if (expected.size() != other.expected.size()) return 1'b0;
    foreach (expected[i]) begin
      if (expected[i].valid != other.expected[i].valid) return 1'b0;
      if (expected[i].valid && expected[i].data != other.expected[i].data) return 1'b0;
      if (expected[i].valid && expected[i].care != other.expected[i].care) return 1'b0;
    end
    foreach (scan[k]) if (!scan[k].same_as(other.scan[k])) return 1'b0;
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

  // off transitions of node k between its last word and this one
  function bit went_off(input int k, input longint latch, output bit powered_off);
    bit off;
    off = 1'b0;
    powered_off = 1'b0;
    foreach (ctx.node_events[k].ids[i]) begin
      int id = ctx.node_events[k].ids[i];
      longint effective;
      if (ctx.events[id].value) continue;
      effective = ctx.events[id].sampled + (ctx.events[id].is_power ? 2 : 1);
      if (effective > node_time[k] && effective <= latch) begin
        off = 1'b1;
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
    return status;
  endfunction

  function logic [WordWidth-1:0] page_word(input int k, input int index, input bit results_lost);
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
      end
      5: word = last_header;
      6: word = ctx.fuse_status;
      7: word = ctx.sched_status;
      8: begin
        word[7:0] = ctx.node_count[7:0];
        word[8]   = ctx.enable_axis;
      end
      default: word = '0;
    endcase
    return word;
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
    ctx.log_setup($sformatf("err %0d", cycle), cycle, $sformatf(
                  "ingress error %s on header %08h", error_name(code), word), -1);
  endfunction

  // ingress: port register and check stage of the test port
  function void ingress(input longint cycle, input bit valid, input logic [WordWidth-1:0] data);
    int error;
    ring_valid = 1'b0;
    ring_kind = KIND_NONE;
    ring_ok = 1'b0;
    ring_data = '0;
    ring_index = -1;
    ring_owner = OwnerNone;
    ring_care = '1;
    ring_packet = -1;
    ring_header = header;

    if (discarding) begin
      if (!valid) begin
        discarding = 1'b0;
      end else begin
        ring_packet = header_cycle;
        ctx.note_end(header_cycle, cycle, ERR_NONE);
      end
      return;
    end

    if (!in_packet) begin
      if (!valid) begin
        if (owner != OWNER_NONE) begin
          release_count++;
          if (release_count >= ctx.release_time || release_count >= 1 && ctx.release_time == 0) begin
            owner = OWNER_NONE;
          end
        end
        return;
      end
      owner = OWNER_TEST_PORT;
      release_count = 0;
      header_cycle = cycle;
      ring_packet = cycle;
      error = header_error(data, node_count);
      ctx.note_header(cycle, data, error);
      if (error != ERR_NONE) begin
        header = data;
        count_error(error, data, cycle);
        discarding = 1'b1;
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
      idle_count++;

      // The bad trailer takes the slot of the idle cycle that completes the limit, and the
      // port's next word is a header because the port has been idle all along.
      if (ctx.stall_limit != 0 && idle_count == ctx.stall_limit) begin
        count_error(ERR_STALL, header, cycle);
        ctx.note_end(header_cycle, cycle, ERR_STALL);
        in_packet = 1'b0;
        release_count = 0;
        ring_valid = 1'b1;
        ring_kind = KIND_TRAILER;
        ring_index = -2;
      end
      return;
    end

    idle_count = 0;
    if (remaining != 0) begin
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
    ctx.note_end(header_cycle, cycle, ring_ok ? ERR_NONE : ERR_CRC);
    if (ring_ok && header[31:28] == OP_CTRL && first_words[0][3:0] == CTRL_CLEAR_ERRORS) begin
      header_errors = '0;
      crc_errors = '0;
      truncations = '0;
      ownership_errors = '0;
      framing_errors = '0;
      last_code = '0;
      last_header = '0;
      ctx.log_setup($sformatf("clear %0d", cycle), cycle, "CTRL clear ingress errors", -1);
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
      default: ;
    endcase
  endfunction

  // one word through every node, in ring order
  function void nodes(input longint cycle);
    if (!ring_valid) return;
    for (int k = 0; k < int'(node_count); k++) begin
      longint latch;
      int event_id;
      int available;
      bit powered_off;
      bit results_lost;
      latch = cycle + k + 2;
      available = avail_at(k, latch, event_id);
      if (went_off(k, latch, powered_off)) begin
        if (node_packet[k] != NODE_IDLE) node_packet[k] = NODE_IGNORING;
        if (powered_off) reset_partition(k);
      end
      node_time[k] = latch;
      results_lost = lost_at(k, latch);

      if (ring_kind == KIND_HEADER) begin
        if (available == 0) node_packet[k] = NODE_IGNORING;
        else node_packet[k] = header_matches(k, ring_data) ? NODE_DELIVERED : NODE_NOT_MATCHED;
      end else if (available == 0 && node_packet[k] != NODE_IDLE) begin
        node_packet[k] = NODE_IGNORING;
      end

      enf_scan_hooks::node_word(this, k, latch, available == 1 && node_packet[k] == NODE_DELIVERED);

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
    end
  endfunction

  function void commit(input int k, input longint latch, input longint cycle);
    bit legal;
    case (ring_header[31:28])
      OP_CFG: begin
        cfg_slice[k] = first_words[0];
        cfg_chain[k] = first_words[1];
        cfg_capture[k] = first_words[2];
        legal = cfg_legal(first_words[0], first_words[1], first_words[2], ctx.enable_compare);
        config_valid[k] = legal && first_words[0][25:24] != SCAN_OFF;
        config_error[k] = !legal;
        ctx.log_setup($sformatf("cfg %0d", cycle), cycle, $sformatf(
                      "CFG %s %08h %08h %08h (%s) from header %08h",
                      mode_name(
                          ring_header[27:26]
                      ),
                      first_words[0],
                      first_words[1],
                      first_words[2],
                      legal ? "legal" : "refused",
                      ring_header
                      ), k);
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
      end
      if (egress_return) begin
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
  function bit step(input longint cycle, input bit valid, input logic [WordWidth-1:0] data,
                    output enf_fork_t request);
    request.kind = FORK_NONE;
    if (stage == 0) begin
      ingress(cycle, valid, data);
      stage = 1;
    end
    if (node_fork(cycle, request)) return 1'b0;
    nodes(cycle);
    egress(cycle);
    stage = 0;
    return 1'b1;
  endfunction
endclass

class enf_ref_model;
  enf_model_context ctx;
  enf_model_world worlds[$];
  int unsigned node_count;
  int unsigned world_limit;
  int unsigned world_overflows;

  // input log
  longint base_cycle;
  bit input_valid[$];
  logic [WordWidth-1:0] input_data[$];
  longint next_cycle;
  bit in_reset;
  longint reset_cycle;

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
    ctx.log_setup($sformatf("reset %0d", cycle), cycle, "core reset", -1);
    in_reset   = 1'b0;
    base_cycle = cycle + 6;
    next_cycle = base_cycle;
    input_valid.delete();
    input_data.delete();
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
    logic [WordWidth-1:0] data;
    bit valid;
    valid   = input_at(cycle, data);
    pending = worlds;
    while (pending.size() != 0) begin
      enf_model_world world = pending.pop_front();
      enf_fork_t request;
      if (world.step(cycle, valid, data, request)) begin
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
    while (next_cycle + longint'(latency()) <= output_cycle) begin
      process(next_cycle);
      next_cycle++;
    end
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

module tb_node;
  import enf_pkg::*;

  localparam int unsigned NodeTotal = 4;
  localparam int unsigned HookSlot = NodeTotal;
  localparam int unsigned ModelTotal = NodeTotal + 1;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned SummaryLength = MaxNodeCount + 1;
  localparam int unsigned ReportLimit = 20;
  localparam int unsigned HookId = 9;
  localparam logic [GroupCount-1:0] HookGroups = 16'h0009;
  localparam logic [WordWidth-1:0] HookNodeWord = 32'h600D_F00D;
  localparam logic [WordWidth-1:0] HookMask = 32'h00FF_F000;
  localparam logic [WordWidth-1:0] HookData = 32'h5A5A_C3C3;
  localparam logic [15:0] HookPageMarker = 16'hC0DE;
  localparam int unsigned NodeIds[NodeTotal] = '{0, 17, 42, 63};

  typedef enum int {
    ACCEPT_NO,
    ACCEPT_YES,
    ACCEPT_UNKNOWN
  } accept_e;

  typedef enum int {
    EVENT_POWER,
    EVENT_ENABLE,
    EVENT_RESET
  } event_kind_e;

  typedef struct {
    longint      edge_number;
    event_kind_e kind;
    int unsigned slot;
    bit          value;
  } tb_event_t;

  typedef logic [WordWidth-1:0] word_queue_t[$];

  typedef struct {
    logic [WordWidth-1:0] slice;
    logic [WordWidth-1:0] chain;
    logic [WordWidth-1:0] capture;
    bit valid;
    bit error;
    string what;
  } legality_case_t;

  // the design takes no header before e+5, which the probe below holds it to
  bit window_closed;

  // scenario tally, checked at the end so that no scenario is skipped silently
  int unsigned errors;
  longint unsigned compared_words;
  int unsigned cfg_commits;
  int unsigned cfg_refusals;
  int unsigned status_fills;
  int unsigned page_fills;
  int unsigned unavailable_fills;
  int unsigned return_merges;
  int unsigned lost_clears;
  int unsigned power_drops;
  int unsigned unspecified_hits;
  int unsigned deferred_headers;
  int unsigned literal_checks;
  int unsigned reset_count;

  function automatic void fail(input string text);
    errors++;
    if (errors <= ReportLimit) begin
      $display("ERROR %0t %s", $time, text);
    end
  endfunction

  // configuration legality, from the CFG payload definition
  function automatic bit fields_apart(input int unsigned first, input int unsigned second,
                                      input int unsigned width);
    return first + width <= second || second + width <= first;
  endfunction

  function automatic bit cfg_legal(input logic [WordWidth-1:0] slice,
                                   input logic [WordWidth-1:0] chain,
                                   input logic [WordWidth-1:0] capture);
    int unsigned stim_offset = slice[4:0];
    int unsigned width = slice[8:5];
    int unsigned exp_offset = slice[13:9];
    int unsigned mask_offset = slice[18:14];
    int unsigned ret_offset = slice[23:19];
    int unsigned mode = slice[25:24];
    int unsigned chain_length = chain[15:0];
    int unsigned chain_count = chain[22:16];
    int unsigned div = chain[29:23];
    int unsigned pulse_count = capture[10:8];
    int unsigned pulse_spacing = capture[15:11];
    bit legal;

    legal = slice[31:26] == 0 && chain[31:30] == 0;
    if (mode != 0) begin
      legal &= width >= 1 && width <= 8;
      legal &= chain_count >= 1 && chain_count <= 64 && chain_length >= 1;
      legal &= div >= 1 && div <= 64 && div * width >= chain_count;
      legal &= pulse_count >= 1 && pulse_count <= 4 && pulse_spacing >= 1;
      legal &= stim_offset + width <= 32;
      if (mode == 1) begin
        legal &= exp_offset + width <= 32 && mask_offset + width <= 32;
        legal &= fields_apart(stim_offset, exp_offset, width);
        legal &= fields_apart(stim_offset, mask_offset, width);
        legal &= fields_apart(exp_offset, mask_offset, width);
      end else if (mode == 2) begin
        legal &= ret_offset + width <= 32 && fields_apart(stim_offset, ret_offset, width);
      end
    end
    return legal;
  endfunction

  // reference node, stepped once per rising edge with the word it latches
  class node_model;
    int unsigned id;
    bit hook;
    logic [WordWidth-1:0] config_words[3];
    bit config_valid;
    bit config_error;
    bit results_lost;
    bit [5:0] power_history;
    bit [1:0] enable_history;
    accept_e accept;
    bit match;
    enf_header_t header;
    int unsigned index;
    int unsigned page;
    bit clear_lost;
    logic [WordWidth-1:0] shadow[3];
    bit [2:0] seen;

    function new(input int unsigned node_id, input bit is_hook);
      id   = node_id;
      hook = is_hook;
      reset();
    endfunction

    function void clear_config();
      config_words = '{default: '0};
      config_valid = 1'b0;
      config_error = 1'b0;
    endfunction

    function void reset();
      clear_config();
      results_lost = 1'b0;
      power_history = '0;
      enable_history = '0;
      accept = ACCEPT_NO;
      match = 1'b0;
      header = '0;
      index = 0;
      page = 0;
      clear_lost = 1'b0;
      shadow = '{default: '0};
      seen = '0;
    endfunction

    function logic [GroupCount-1:0] groups();
      return hook ? HookGroups : config_words[2][31:16];
    endfunction

    function logic [WordWidth-1:0] node_word();
      if (hook) return HookNodeWord;
      return {8'hA5, 13'd0, config_error, config_valid, 1'b0, results_lost, 1'b1, 6'(id)};
    endfunction

    function logic [WordWidth-1:0] unavailable_word();
      return {8'h5A, 16'd0, results_lost, 1'b0, 6'(id)};
    endfunction

    function logic [WordWidth-1:0] page_word(input int unsigned word_number);
      if (hook) return {HookPageMarker, 4'd0, 4'(page), 4'd0, 4'(word_number)};
      if (page != 0) return '0;
      case (word_number)
        1: return node_word();
        2, 3, 4: return config_words[word_number-2];
        6: return 32'd3;
        default: return '0;
      endcase
    endfunction

    function bit destination(input enf_header_t word);
      case (word.dest_mode)
        DEST_UNICAST: return int'(word.dest) == id;
        DEST_GROUP: return groups() [word.dest[3:0]];
        DEST_BROADCAST: return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // complain when the outcome depends on the freedom window after power-on
    function bit decided(input string what);
      if (accept == ACCEPT_UNKNOWN) begin
        unspecified_hits++;
        fail($sformatf("node %0d: %s inside the power-on window", id, what));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function enf_ring_word_t step(input enf_ring_word_t word, input bit power_in,
                                  input bit enable_in);
      enf_ring_word_t out_word;
      accept_e available;
      bit power_applied;
      int unsigned slot;

      power_history  = {power_history[4:0], power_in};
      enable_history = {enable_history[0], enable_in};
      power_applied  = power_history[2];

      if (!power_applied || !enable_history[1]) available = ACCEPT_NO;
      else if (&power_history[5:2]) available = ACCEPT_YES;
      else if (window_closed) available = ACCEPT_NO;
      else available = ACCEPT_UNKNOWN;

      if (!power_applied && !hook) clear_config();
      if (power_history[3] && !power_applied) begin
        results_lost = 1'b1;
        power_drops++;
      end

      if (word.valid && word.kind == KIND_HEADER) begin
        accept = available;
      end else if (available == ACCEPT_NO) begin
        accept = ACCEPT_NO;
      end else if (available == ACCEPT_UNKNOWN && accept == ACCEPT_YES) begin
        accept = ACCEPT_UNKNOWN;
      end

      out_word = word;
      if (!word.valid) return out_word;

      unique case (word.kind)
        KIND_HEADER: begin
          header = enf_header_t'(word.data);
          match  = destination(header);
          index  = 0;
          seen   = '0;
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
                  unavailable_fills++;
                end else if (match) begin
                  out_word.data = node_word();
                  status_fills++;
                end
              end
            end else if (header.dest_mode == DEST_UNICAST && int'(header.dest) == id &&
                         slot >= 1 && slot <= PageWords) begin
              if (decided("page word")) begin
                if (accept == ACCEPT_NO) begin
                  out_word.data = unavailable_word();
                  unavailable_fills++;
                end else begin
                  out_word.data = page_word(slot);
                  page_fills++;
                end
              end
            end
            if (slot == 0) begin
              page = word.data[3:0];
              clear_lost = word.data[31];
            end
          end else if (header.opcode == OP_STREAM && hook && match && accept != ACCEPT_NO) begin
            if (decided("stream return")) begin
              out_word.data = (word.data & ~HookMask) | (HookData & HookMask);
              return_merges++;
            end
          end else if (header.opcode == OP_CFG && !hook && match && accept != ACCEPT_NO &&
                       slot < 3) begin
            if (decided("configuration word")) begin
              shadow[slot] = word.data;
              seen[slot]   = 1'b1;
            end
          end
        end

        KIND_TRAILER: begin
          if (header.opcode == OP_CFG && !hook && match && accept != ACCEPT_NO &&
              word.trailer_ok && seen == 3'b111) begin
            if (decided("configuration commit")) begin
              config_words = shadow;
              config_valid = cfg_legal(shadow[0], shadow[1], shadow[2]) && shadow[0][25:24] != 0;
              config_error = !cfg_legal(shadow[0], shadow[1], shadow[2]);
              cfg_commits++;
              if (config_error) cfg_refusals++;
            end
          end
          if (header.opcode == OP_STATUS && header.dest_mode == DEST_UNICAST &&
              int'(header.dest) == id && accept != ACCEPT_NO && word.trailer_ok && clear_lost) begin
            if (decided("clear of results lost")) begin
              if (results_lost) lost_clears++;
              results_lost = 1'b0;
            end
          end
          accept = ACCEPT_NO;
          header = '0;
        end

        default: ;
      endcase
      return out_word;
    endfunction
  endclass

  // captured packet at a monitored output
  class frame_record;
    logic [WordWidth-1:0] header;
    logic [WordWidth-1:0] payload[$];
    bit trailer_ok;
  endclass

  class frame_collector;
    frame_record open;
    frame_record frames[$];

    function void collect(input enf_ring_word_t word, input bit running);
      if (!running) begin
        open = null;
        return;
      end
      if (!word.valid) return;
      unique case (word.kind)
        KIND_HEADER: begin
          open = new();
          open.header = word.data;
        end
        KIND_PAYLOAD: if (open != null) open.payload.push_back(word.data);
        KIND_TRAILER:
        if (open != null) begin
          open.trailer_ok = word.trailer_ok;
          frames.push_back(open);
          open = null;
        end
        default: ;
      endcase
    endfunction

    function frame_record take(input logic [WordWidth-1:0] header);
      frame_record frame;
      while (frames.size() != 0) begin
        frame = frames.pop_front();
        if (frame.header == header) return frame;
      end
      return null;
    endfunction
  endclass

  logic clk;
  logic rst_n;
  enf_ring_word_t ring_word[NodeTotal+1];
  enf_ctrl_word_t ctrl_word[NodeTotal+1];
  logic node_power_on[ModelTotal];
  logic regs_node_enable[ModelTotal];

  logic [NodeTotal-1:0][2:0] node_sched_request;
  logic [NodeTotal-1:0] node_regs_irq;
  logic [NodeTotal-1:0][ChainCount-1:0] scan_si;
  logic [NodeTotal-1:0] scan_en;
  logic [NodeTotal-1:0] cg_en;
  enf_mem_req_t [NodeTotal-1:0][MemPerNode-1:0] mem_req;
  enf_repair_reg_t [NodeTotal-1:0][MemPerNode-1:0] mem_repair;
  logic [NodeTotal-1:0][ChainCount-1:0] scan_so;
  logic [NodeTotal-1:0][MemPerNode-1:0][MemDataWidth-1:0] mem_rdata;
  enf_mem_desc_t [NodeTotal-1:0][MemPerNode-1:0] mem_desc;

  enf_ring_word_t hook_out_word;
  logic hook_partition_rst_n;
  enf_ring_word_t hook_partition_word;
  logic [NodeIdWidth:0] hook_partition_index;
  logic [PageWidth-1:0] hook_status_page;
  logic [PageWidth-1:0] hook_status_select;
  logic hook_results_lost;
  logic hook_enabled;
  logic hook_powered;

  node_model models[ModelTotal];
  enf_ring_word_t expected_word[ModelTotal];
  enf_ctrl_word_t expected_ctrl[NodeTotal];
  enf_ring_word_t drive_queue[$];
  tb_event_t events[$];
  longint edge_count;
  longint last_header_edge;
  longint power_on_edge[ModelTotal];
  bit defer_headers;
  frame_collector tail;
  frame_collector hook;

  // chain under test
  for (genvar node = 0; node < NodeTotal; node++) begin : g_node
    enf_node u_node (
        .clk               (clk),
        .rst_n             (rst_n),
        .node_id           (NodeIdWidth'(NodeIds[node])),
        .node_power_on     (node_power_on[node]),
        .regs_node_enable  (regs_node_enable[node]),
        .ring_in_word      (ring_word[node]),
        .ring_out_word     (ring_word[node+1]),
        .ctrl_in_word      (ctrl_word[node]),
        .ctrl_out_word     (ctrl_word[node+1]),
        .node_sched_request(node_sched_request[node]),
        .sched_node_grant  (3'd0),
        .node_regs_irq     (node_regs_irq[node]),
        .scan_si           (scan_si[node]),
        .scan_so           (scan_so[node]),
        .scan_en           (scan_en[node]),
        .cg_en             (cg_en[node]),
        .mem_req           (mem_req[node]),
        .mem_rdata         (mem_rdata[node]),
        .mem_desc          (mem_desc[node]),
        .mem_repair        (mem_repair[node])
    );
  end

  // a lone router beside node 0, with fixed partition answers and a nonzero return mask
  enf_ring_router u_hook_router (
      .clk(clk),
      .rst_n(rst_n),
      .node_id_i(NodeIdWidth'(HookId)),
      .node_power_on(node_power_on[HookSlot]),
      .regs_node_enable(regs_node_enable[HookSlot]),
      .ring_in_word(ring_word[0]),
      .ring_out_word(hook_out_word),
      .router_partition_rst_n(hook_partition_rst_n),
      .router_partition_word(hook_partition_word),
      .router_partition_index(hook_partition_index),
      .cfg_router_groups(HookGroups),
      .router_status_page(hook_status_page),
      .router_status_select(hook_status_select),
      .router_status_results_lost(hook_results_lost),
      .router_status_enabled(hook_enabled),
      .router_status_powered(hook_powered),
      .status_router_node_word(HookNodeWord),
      .status_router_page_word({HookPageMarker, 4'd0, hook_status_page, 4'd0, hook_status_select}),
      .scan_router_return_mask(HookMask),
      .scan_router_return_data(HookData)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // packet building
  function automatic logic [WordWidth-1:0] make_header(
      input enf_opcode_e opcode, input enf_dest_mode_e mode, input int unsigned dest, input bit ret,
      input int unsigned length);
    enf_header_t header;
    header.opcode = opcode;
    header.dest_mode = mode;
    header.dest = 6'(dest);
    header.ret = ret;
    header.reserved = '0;
    header.length = LengthWidth'(length);
    return header;
  endfunction

  function automatic logic [WordWidth-1:0] slice_word(
      input int unsigned stim, input int unsigned width, input int unsigned exp_offset,
      input int unsigned mask_offset, input int unsigned ret_offset, input int unsigned mode);
    return {6'd0, 2'(mode), 5'(ret_offset), 5'(mask_offset), 5'(exp_offset), 4'(width), 5'(stim)};
  endfunction

  function automatic logic [WordWidth-1:0] chain_word(
      input int unsigned length, input int unsigned chains, input int unsigned div);
    return {2'd0, 7'(div), 7'(chains), 16'(length)};
  endfunction

  function automatic logic [WordWidth-1:0] capture_word(
      input int unsigned settle, input int unsigned pulses, input int unsigned spacing,
      input logic [GroupCount-1:0] groups);
    return {groups, 5'(spacing), 3'(pulses), 8'(settle)};
  endfunction

  function automatic enf_ring_word_t ring(input enf_kind_e kind, input logic [WordWidth-1:0] data,
                                          input bit trailer_ok, input enf_source_e source);
    enf_ring_word_t word;
    word.valid = 1'b1;
    word.kind = kind;
    word.trailer_ok = kind == KIND_TRAILER ? trailer_ok : 1'b0;
    word.source = source;
    word.data = data;
    return word;
  endfunction

  // edge at which the next queued word is latched by node 0
  function automatic longint next_edge();
    return edge_count + 2 + longint'(drive_queue.size());
  endfunction

  function automatic void queue_idle(input int unsigned count);
    repeat (count) drive_queue.push_back('0);
  endfunction

  // returns the node 0 edge of every word, header first and trailer last
  function automatic void queue_packet(input logic [WordWidth-1:0] header,
                                       input word_queue_t payload, input bit trailer_ok,
                                       input int unsigned idle_percent, output longint edges[$]);
    logic [WordWidth-1:0] crc;
    enf_source_e source;
    source = enf_source_e'($urandom_range(0, 2));
    edges.delete();
    crc = crc32_word(CrcInit, header);
    edges.push_back(next_edge());
    drive_queue.push_back(ring(KIND_HEADER, header, 1'b0, source));
    foreach (payload[i]) begin
      while ($urandom_range(0, 99) < idle_percent) queue_idle(1);
      crc = crc32_word(crc, payload[i]);
      edges.push_back(next_edge());
      drive_queue.push_back(ring(KIND_PAYLOAD, payload[i], 1'b0, source));
    end
    while ($urandom_range(0, 99) < idle_percent) queue_idle(1);
    edges.push_back(next_edge());
    drive_queue.push_back(ring(
                          KIND_TRAILER, trailer_ok ? crc ^ CrcFinalXor : crc, trailer_ok, source));
  endfunction

  function automatic word_queue_t random_payload(input int unsigned length);
    word_queue_t payload;
    repeat (length) payload.push_back($urandom());
    return payload;
  endfunction

  function automatic word_queue_t status_payload(input int unsigned page, input bit clear,
                                                 input int unsigned length);
    word_queue_t payload;
    payload = random_payload(length);
    payload[0] = {clear, 27'($urandom()), 4'(page)};
    return payload;
  endfunction

  // events are applied before the word that the same edge latches
  function automatic void schedule(input longint edge_number, input event_kind_e kind,
                                   input int unsigned slot, input bit value);
    tb_event_t item;
    if (edge_number <= edge_count + 1) begin
      fail($sformatf("event for edge %0d scheduled too late at edge %0d", edge_number, edge_count));
    end
    item.edge_number = edge_number;
    item.kind = kind;
    item.slot = slot;
    item.value = value;
    events.push_back(item);
  endfunction

  function automatic void apply_events();
    tb_event_t later[$];
    foreach (events[i]) begin
      if (events[i].edge_number != edge_count + 1) begin
        later.push_back(events[i]);
        continue;
      end
      unique case (events[i].kind)
        EVENT_POWER: begin
          if (events[i].value && !node_power_on[events[i].slot]) begin
            power_on_edge[events[i].slot] = edge_count + 1;
          end
          node_power_on[events[i].slot] = events[i].value;
        end
        EVENT_ENABLE: regs_node_enable[events[i].slot] = events[i].value;
        default: begin
          rst_n = events[i].value;
          if (!events[i].value) begin
            drive_queue.delete();
            reset_count++;
          end else begin
            for (int unsigned slot = 0; slot < ModelTotal; slot++) begin
              if (node_power_on[slot]) power_on_edge[slot] = edge_count + 1;
            end
          end
        end
      endcase
    end
    events = later;
  endfunction

  // a header is held back while it would reach a node inside its power-on window
  function automatic bit header_blocked(input longint edge_number);
    longint reach;
    for (int unsigned slot = 0; slot < ModelTotal; slot++) begin
      reach = edge_number + (slot == HookSlot ? 0 : slot);
      if (reach >= power_on_edge[slot] + 2 && reach <= power_on_edge[slot] + 4) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void drive_next();
    enf_ring_word_t word;
    word = '0;
    if (rst_n && drive_queue.size() != 0) begin
      if (defer_headers && drive_queue[0].valid && drive_queue[0].kind == KIND_HEADER &&
          header_blocked(
              edge_count + 1
          )) begin
        deferred_headers++;
      end else begin
        word = drive_queue.pop_front();
      end
    end
    if (word.valid && word.kind == KIND_HEADER) last_header_edge = edge_count + 1;
    ring_word[0] = word;
    ctrl_word[0] = rst_n ? enf_ctrl_word_t'({$urandom(), $urandom()}) : '0;
  endfunction

  // reference step for the rising edge just taken
  function automatic void model_edge();
    enf_ring_word_t in_word;
    if (!rst_n) begin
      foreach (models[slot]) begin
        models[slot].reset();
        expected_word[slot] = '0;
      end
      foreach (expected_ctrl[slot]) expected_ctrl[slot] = '0;
      return;
    end
    for (int slot = NodeTotal - 1; slot >= 0; slot--) begin
      in_word = slot == 0 ? ring_word[0] : expected_word[slot-1];
      expected_word[slot] = models[slot].step(in_word, node_power_on[slot], regs_node_enable[slot]);
      expected_ctrl[slot] = slot == 0 ? ctrl_word[0] : expected_ctrl[slot-1];
    end
    expected_word[HookSlot] =
        models[HookSlot].step(ring_word[0], node_power_on[HookSlot], regs_node_enable[HookSlot]);
  endfunction

  function automatic void compare_outputs();
    for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
      compared_words++;
      if (ring_word[slot+1] !== expected_word[slot]) begin
        fail($sformatf(
             "edge %0d node %0d out %h expected %h",
             edge_count,
             NodeIds[slot],
             ring_word[slot+1],
             expected_word[slot]
             ));
      end
      if (ctrl_word[slot+1] !== expected_ctrl[slot]) begin
        fail($sformatf(
             "edge %0d node %0d control word %h expected %h",
             edge_count,
             NodeIds[slot],
             ctrl_word[slot+1],
             expected_ctrl[slot]
             ));
      end
    end
    compared_words++;
    if (hook_out_word !== expected_word[HookSlot]) begin
      fail($sformatf(
           "edge %0d lone router out %h expected %h",
           edge_count,
           hook_out_word,
           expected_word[HookSlot]
           ));
    end
    if (node_sched_request !== '0 || node_regs_irq !== '0 || mem_req !== '0 ||
        mem_repair !== '0) begin
      fail($sformatf("edge %0d outputs of absent units not inactive", edge_count));
    end
  endfunction

  task automatic tick();
    @(posedge clk);
    edge_count++;
    model_edge();
    @(negedge clk);
    compare_outputs();
    tail.collect(ring_word[NodeTotal], rst_n);
    hook.collect(hook_out_word, rst_n);
    apply_events();
    drive_next();
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain();
    while (drive_queue.size() != 0 || events.size() != 0) tick();
    run(NodeTotal + 4);
  endtask

  // literal checks on packets that left the chain, with values typed from the packet format
  function automatic frame_record take_frame(input frame_collector collector,
                                             input logic [WordWidth-1:0] header);
    frame_record frame;
    frame = collector.take(header);
    if (frame == null) fail($sformatf("no frame with header %h left the router", header));
    return frame;
  endfunction

  function automatic void expect_word(input frame_record frame, input int unsigned slot,
                                      input logic [WordWidth-1:0] value, input string what);
    literal_checks++;
    if (frame == null) return;
    if (slot >= frame.payload.size()) begin
      fail($sformatf("%s: frame has %0d words", what, frame.payload.size()));
    end else if (frame.payload[slot] !== value) begin
      fail($sformatf(
           "%s: payload word %0d is %h, expected %h", what, slot, frame.payload[slot], value));
    end
  endfunction

  function automatic void expect_page(input frame_record frame,
                                      input logic [WordWidth-1:0] words[16], input string what);
    for (int unsigned slot = 1; slot <= PageWords; slot++) begin
      expect_word(frame, slot, words[slot-1], $sformatf("%s word %0d", what, slot));
    end
  endfunction

  function automatic void expect_unavailable_page(
      input frame_record frame, input logic [WordWidth-1:0] value, input string what);
    logic [WordWidth-1:0] words[16];
    words = '{default: value};
    expect_page(frame, words, what);
  endfunction

  function automatic void expect_node_page(
      input frame_record frame, input logic [WordWidth-1:0] status,
      input logic [WordWidth-1:0] slice, input logic [WordWidth-1:0] chain,
      input logic [WordWidth-1:0] capture, input string what);
    logic [WordWidth-1:0] words[16];
    words = '{default: '0};
    words[0] = status;
    words[1] = slice;
    words[2] = chain;
    words[3] = capture;
    words[5] = 32'h0000_0003;
    expect_page(frame, words, what);
  endfunction

  // packet shorthands, each returns the header it sent
  function automatic logic [WordWidth-1:0] send_cfg(
      input enf_dest_mode_e mode, input int unsigned dest, input logic [WordWidth-1:0] slice,
      input logic [WordWidth-1:0] chain, input logic [WordWidth-1:0] capture, input bit trailer_ok,
      input int unsigned idle_percent);
    logic [WordWidth-1:0] header;
    word_queue_t payload;
    longint edges[$];
    header  = make_header(OP_CFG, mode, dest, 1'b1, CfgLength);
    payload = '{slice, chain, capture};
    queue_packet(header, payload, trailer_ok, idle_percent, edges);
    return header;
  endfunction

  function automatic logic [WordWidth-1:0] send_page_request(
      input int unsigned dest, input int unsigned page, input bit clear, input bit trailer_ok,
      input int unsigned idle_percent);
    logic [WordWidth-1:0] header;
    longint edges[$];
    header = make_header(OP_STATUS, DEST_UNICAST, dest, 1'b1, StatusPageLength);
    queue_packet(header, status_payload(page, clear, StatusPageLength), trailer_ok, idle_percent,
                 edges);
    return header;
  endfunction

  function automatic logic [WordWidth-1:0] send_summary(
      input enf_dest_mode_e mode, input int unsigned group, input int unsigned idle_percent,
      output word_queue_t payload, output longint edges[$]);
    logic [WordWidth-1:0] header;
    header  = make_header(OP_STATUS, mode, group, 1'b1, SummaryLength);
    payload = status_payload(0, 1'b0, SummaryLength);
    queue_packet(header, payload, 1'b1, idle_percent, edges);
    return header;
  endfunction

  function automatic logic [WordWidth-1:0] status_of(input int unsigned id, input bit valid,
                                                     input bit error, input bit lost);
    return {8'hA5, 13'd0, error, valid, 1'b0, lost, 1'b1, 6'(id)};
  endfunction

  function automatic logic [WordWidth-1:0] unavailable_of(input int unsigned id, input bit lost);
    return {8'h5A, 16'd0, lost, 1'b0, 6'(id)};
  endfunction

  // directed scenarios
  logic [WordWidth-1:0] cfg_slice_17;
  logic [WordWidth-1:0] cfg_chain_17;
  logic [WordWidth-1:0] cfg_capture_17;
  logic [WordWidth-1:0] cfg_slice_42;
  logic [WordWidth-1:0] cfg_chain_42;
  logic [WordWidth-1:0] cfg_capture_42;

  task automatic reset_with_first_word();
    logic [WordWidth-1:0] header;
    frame_record frame;
    longint release_edge;

    schedule(edge_count + 2, EVENT_RESET, 0, 1'b0);
    run(4);
    release_edge = edge_count + 2;
    schedule(release_edge, EVENT_RESET, 0, 1'b1);

    // the first word after reset reaches node 0 while its partition is still held in reset
    header = send_page_request(NodeIds[0], 0, 1'b0, 1'b1, 0);
    drain();
    frame = take_frame(tail, header);
    expect_unavailable_page(frame, unavailable_of(NodeIds[0], 1'b0), "first word after reset");
  endtask

  task automatic directed_basic();
    logic [WordWidth-1:0] header;
    frame_record frame;
    word_queue_t payload;
    longint edges[$];

    // broadcast summary with every node fresh
    header = send_summary(DEST_BROADCAST, 0, 20, payload, edges);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 0, payload[0], "summary page word");
    expect_word(frame, 1, 32'hA500_0040, "summary node 0");
    expect_word(frame, 2, payload[2], "summary word 2");
    expect_word(frame, 18, 32'hA500_0051, "summary node 17");
    expect_word(frame, 43, 32'hA500_006A, "summary node 42");
    expect_word(frame, 64, 32'hA500_007F, "summary node 63");
    expect_word(frame, 10, payload[10], "summary word of the lone router in the chain");
    frame = take_frame(hook, header);
    expect_word(frame, 10, HookNodeWord, "lone router summary word");

    // unicast configuration and page 0
    cfg_slice_17   = slice_word(0, 8, 8, 16, 0, SCAN_COMPARE);
    cfg_chain_17   = chain_word(1536, 64, 8);
    cfg_capture_17 = capture_word(4, 2, 3, 16'h0009);
    void'(send_cfg(DEST_UNICAST, 17, cfg_slice_17, cfg_chain_17, cfg_capture_17, 1'b1, 20));
    header = send_page_request(17, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_node_page(frame, 32'hA500_0251, 32'h0104_1100, 32'h0440_0600, 32'h0009_1A04,
                     "node 17 page 0");

    header = send_page_request(42, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_node_page(frame, 32'hA500_006A, '0, '0, '0, "node 42 page 0 before any CFG");

    header = send_page_request(17, 5, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_unavailable_page(frame, '0, "node 17 page 5");
  endtask

  task automatic directed_groups();
    logic [WordWidth-1:0] header;
    frame_record frame;
    word_queue_t payload;
    longint edges[$];

    // everyone in group 1, node 42 also in group 5
    void'(send_cfg(DEST_BROADCAST, 0, '0, '0, capture_word(0, 0, 0, 16'h0002), 1'b1, 20));
    cfg_slice_42   = slice_word(3, 5, 0, 0, 0, SCAN_LOAD);
    cfg_chain_42   = chain_word(100, 20, 4);
    cfg_capture_42 = capture_word(1, 1, 1, 16'h0022);
    void'(send_cfg(DEST_UNICAST, 42, '0, '0, capture_word(0, 0, 0, 16'h0022), 1'b1, 20));
    void'(send_cfg(DEST_GROUP, 5, cfg_slice_42, cfg_chain_42, cfg_capture_42, 1'b1, 20));

    header = send_summary(DEST_GROUP, 1, 20, payload, edges);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 1, 32'hA500_0040, "group 1 node 0");
    expect_word(frame, 18, 32'hA500_0051, "group 1 node 17");
    expect_word(frame, 43, 32'hA500_026A, "group 1 node 42");
    expect_word(frame, 64, 32'hA500_007F, "group 1 node 63");

    header = send_summary(DEST_GROUP, 5, 20, payload, edges);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 1, payload[1], "group 5 non-member node 0");
    expect_word(frame, 18, payload[18], "group 5 non-member node 17");
    expect_word(frame, 43, 32'hA500_026A, "group 5 node 42");
    expect_word(frame, 64, payload[64], "group 5 non-member node 63");

    header = send_page_request(42, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_node_page(frame, 32'hA500_026A, cfg_slice_42, cfg_chain_42, cfg_capture_42,
                     "node 42 page 0 after group CFG");

    // the lone router is in groups 0 and 3
    header = send_summary(DEST_GROUP, 3, 20, payload, edges);
    drain();
    frame = take_frame(hook, header);
    expect_word(frame, 10, HookNodeWord, "lone router in group 3");
    expect_word(frame, 18, payload[18], "lone router leaves node 17 alone");
  endtask

  task automatic directed_refusals();
    logic [WordWidth-1:0] header;
    logic [WordWidth-1:0] slice;
    logic [WordWidth-1:0] chain;
    logic [WordWidth-1:0] capture;
    frame_record frame;
    word_queue_t payload;
    longint edges[$];

    // overlapping expected and mask fields, still joins group 8
    slice   = slice_word(0, 8, 8, 10, 0, SCAN_COMPARE);
    chain   = chain_word(10, 8, 1);
    capture = capture_word(2, 1, 1, 16'h0100);
    void'(send_cfg(DEST_UNICAST, 63, slice, chain, capture, 1'b1, 20));
    header = send_page_request(63, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_node_page(frame, 32'hA500_047F, slice, chain, capture, "refused CFG on node 63");

    header = send_summary(DEST_GROUP, 8, 20, payload, edges);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 64, 32'hA500_047F, "refused CFG membership applies");
    expect_word(frame, 1, payload[1], "node 0 outside group 8");

    // too few bits per shift for the chain count
    slice   = slice_word(0, 4, 0, 0, 0, SCAN_LOAD);
    chain   = chain_word(10, 9, 2);
    capture = capture_word(2, 1, 1, 16'h0000);
    void'(send_cfg(DEST_UNICAST, 0, slice, chain, capture, 1'b1, 20));
    header = send_page_request(0, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_node_page(frame, 32'hA500_0440, slice, chain, capture, "refused div on node 0");

    // a bad trailer leaves node 17 as it was
    void'(send_cfg(
        DEST_UNICAST,
        17,
        slice_word(
            1, 1, 0, 0, 0, SCAN_LOAD
        ),
        chain_word(
            1, 1, 1
        ),
        capture_word(
            1, 1, 1, 16'hFFFF
        ),
        1'b0,
        20
    ));
    header = send_page_request(17, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_node_page(frame, 32'hA500_0051, '0, '0, capture_word(0, 0, 0, 16'h0002),
                     "bad trailer CFG not applied");
  endtask

  // a CFG trailer and the next header on consecutive edges
  task automatic directed_back_to_back();
    logic [WordWidth-1:0] header;
    frame_record frame;
    word_queue_t payload;
    longint edges[$];

    void'(send_cfg(DEST_UNICAST, 0, '0, '0, capture_word(0, 0, 0, 16'h0040), 1'b1, 0));
    header = send_summary(DEST_GROUP, 6, 0, payload, edges);
    void'(send_cfg(DEST_UNICAST, 0, '0, '0, capture_word(0, 0, 0, 16'h0000), 1'b1, 0));
    void'(send_summary(DEST_GROUP, 6, 0, payload, edges));
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 1, 32'hA500_0040, "membership in force on the next edge");
    frame = take_frame(tail, header);
    expect_word(frame, 1, payload[1], "membership removed on the next edge");
  endtask

  task automatic directed_power();
    logic [WordWidth-1:0] header;
    frame_record frame;
    word_queue_t payload;
    longint edges[$];
    longint header_edge;

    // node 17 powers off while a stream passes
    void'(send_cfg(DEST_UNICAST, 17, cfg_slice_17, cfg_chain_17, cfg_capture_17, 1'b1, 0));
    queue_packet(make_header(OP_STREAM, DEST_BROADCAST, 0, 1'b1, 30), random_payload(30), 1'b1, 20,
                 edges);
    schedule(edges[10], EVENT_POWER, 1, 1'b0);
    drain();

    // in one summary, node 42 drops so its word latches at e+2, node 63 so its word latches at e+1
    queue_idle(4);
    header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
    schedule(edges[44], EVENT_POWER, 2, 1'b0);
    schedule(edges[65] + 2, EVENT_POWER, 3, 1'b0);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 18, unavailable_of(17, 1'b1), "node 17 off");
    expect_word(frame, 43, unavailable_of(42, 1'b1), "node 42 word at the power drop");
    expect_word(frame, 64, status_of(63, 1'b0, 1'b1, 1'b0), "node 63 word before the drop");

    header = send_page_request(17, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_unavailable_page(frame, unavailable_of(17, 1'b1), "page request to node 17 off");

    // node 17 returns during a summary and waits for the next header
    queue_idle(4);
    header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
    schedule(edges[0] + 1, EVENT_POWER, 1, 1'b1);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 18, unavailable_of(17, 1'b1), "node 17 powered on mid-packet");

    // header at node 63 exactly five edges after power-on, at node 42 one edge after
    queue_idle(8);
    header_edge = next_edge();
    schedule(header_edge + 3 - 5, EVENT_POWER, 3, 1'b1);
    schedule(header_edge + 2 - 1, EVENT_POWER, 2, 1'b1);
    header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 18, status_of(17, 1'b0, 1'b0, 1'b1), "node 17 after power-on");
    expect_word(frame, 43, unavailable_of(42, 1'b1), "node 42 header one edge after power-on");
    expect_word(frame, 64, status_of(63, 1'b0, 1'b0, 1'b1), "node 63 header five edges after");

    // clear_lost needs a good trailer
    header = send_page_request(17, 0, 1'b1, 1'b0, 20);
    drain();
    header = send_page_request(17, 0, 1'b1, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 1, status_of(17, 1'b0, 1'b0, 1'b1), "clear with a bad trailer");
    frame = take_frame(tail, header);
    expect_word(frame, 1, status_of(17, 1'b0, 1'b0, 1'b1), "frame of the clear shows the loss");
    void'(send_page_request(42, 0, 1'b1, 1'b1, 20));
    void'(send_page_request(63, 0, 1'b1, 1'b1, 20));
    header = send_summary(DEST_BROADCAST, 0, 20, payload, edges);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 18, status_of(17, 1'b0, 1'b0, 1'b0), "node 17 loss cleared");
    expect_word(frame, 43, status_of(42, 1'b0, 1'b0, 1'b0), "node 42 loss cleared");

    // the last edge of the window, where this design is still unavailable
    schedule(next_edge(), EVENT_POWER, 3, 1'b0);
    queue_idle(12);
    header_edge = next_edge();
    schedule(header_edge + 3 - 4, EVENT_POWER, 3, 1'b1);
    window_closed = 1'b1;
    header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
    drain();
    window_closed = 1'b0;
    frame = take_frame(tail, header);
    expect_word(frame, 64, unavailable_of(63, 1'b1), "node 63 header four edges after power-on");
  endtask

  // boundaries of the configuration rules, each read back through page 0 of node 0
  task automatic directed_legality();
    legality_case_t cases[$];
    logic [WordWidth-1:0] header;
    frame_record frame;

    cases.push_back('{slice_word(31, 1, 0, 0, 0, SCAN_LOAD), chain_word(1, 64, 64),
                    capture_word(0, 4, 31, 0), 1, 0, "widest chain and last bit"});
    cases.push_back('{slice_word(24, 8, 16, 8, 0, SCAN_COMPARE), chain_word(9, 64, 8),
                    capture_word(9, 1, 1, 0), 1, 0, "touching compare fields"});
    cases.push_back('{slice_word(0, 8, 0, 0, 7, SCAN_RETURN), chain_word(9, 8, 1),
                    capture_word(9, 1, 1, 0), 0, 1, "return field overlaps by one bit"});
    cases.push_back('{slice_word(0, 8, 0, 0, 8, SCAN_RETURN), chain_word(9, 8, 1),
                    capture_word(9, 1, 1, 0), 1, 0, "return field next to stimulus"});
    cases.push_back('{slice_word(0, 9, 0, 0, 0, SCAN_LOAD), chain_word(9, 8, 1),
                    capture_word(9, 1, 1, 0), 0, 1, "width 9"});
    cases.push_back('{slice_word(25, 8, 0, 0, 0, SCAN_LOAD), chain_word(9, 8, 1),
                    capture_word(9, 1, 1, 0), 0, 1, "stimulus past bit 31"});
    cases.push_back('{slice_word(0, 8, 8, 28, 0, SCAN_COMPARE), chain_word(9, 8, 1),
                    capture_word(9, 1, 1, 0), 0, 1, "mask past bit 31"});
    cases.push_back('{slice_word(0, 1, 0, 0, 0, SCAN_LOAD), chain_word(1, 65, 65),
                    capture_word(0, 1, 1, 0), 0, 1, "65 chains"});
    cases.push_back('{slice_word(0, 2, 0, 0, 0, SCAN_LOAD), chain_word(1, 64, 65),
                    capture_word(0, 1, 1, 0), 0, 1, "div 65"});
    cases.push_back('{slice_word(0, 3, 0, 0, 0, SCAN_LOAD), chain_word(1, 9, 3),
                    capture_word(0, 1, 1, 0), 1, 0, "div times width equals chains"});
    cases.push_back('{slice_word(0, 3, 0, 0, 0, SCAN_LOAD), chain_word(1, 10, 3),
                    capture_word(0, 1, 1, 0), 0, 1, "one chain too many"});
    cases.push_back('{slice_word(0, 3, 0, 0, 0, SCAN_LOAD), chain_word(0, 9, 3),
                    capture_word(0, 1, 1, 0), 0, 1, "chain length 0"});
    cases.push_back('{slice_word(0, 3, 0, 0, 0, SCAN_LOAD), chain_word(1, 0, 3),
                    capture_word(0, 1, 1, 0), 0, 1, "no chains"});
    cases.push_back('{slice_word(0, 3, 0, 0, 0, SCAN_LOAD), chain_word(1, 9, 3),
                    capture_word(0, 5, 1, 0), 0, 1, "five pulses"});
    cases.push_back('{slice_word(0, 3, 0, 0, 0, SCAN_LOAD), chain_word(1, 9, 3),
                    capture_word(0, 0, 1, 0), 0, 1, "no pulse"});
    cases.push_back('{slice_word(0, 3, 0, 0, 0, SCAN_LOAD), chain_word(1, 9, 3),
                    capture_word(0, 1, 0, 0), 0, 1, "pulse spacing 0"});
    cases.push_back('{slice_word(7, 0, 3, 3, 3, SCAN_OFF), chain_word(0, 0, 0),
                    capture_word(0, 0, 0, 0), 0, 0, "mode off ignores the fields"});
    cases.push_back('{slice_word(0, 0, 0, 0, 0, SCAN_OFF) | 32'h0400_0000, '0, '0, 0, 1,
                    "reserved bit of the slice word"});
    cases.push_back('{slice_word(0, 3, 0, 0, 0, SCAN_LOAD), chain_word(1, 9, 3) | 32'h4000_0000,
                    capture_word(0, 1, 1, 0), 0, 1, "reserved bit of the chain word"});

    foreach (cases[i]) begin
      void'(send_cfg(DEST_UNICAST, 0, cases[i].slice, cases[i].chain, cases[i].capture, 1'b1, 20));
      header = send_page_request(0, 0, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(tail, header);
      expect_node_page(frame, status_of(0, cases[i].valid, cases[i].error, 1'b0), cases[i].slice,
                       cases[i].chain, cases[i].capture, cases[i].what);
    end
  endtask

  task automatic directed_enable();
    logic [WordWidth-1:0] header;
    frame_record frame;
    word_queue_t payload;
    longint edges[$];
    longint slot_edge;
    longint header_edge;

    void'(send_cfg(DEST_UNICAST, 42, cfg_slice_42, cfg_chain_42, cfg_capture_42, 1'b1, 20));
    drain();

    // disable seen one edge before node 42 latches its word
    queue_idle(4);
    header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
    slot_edge = edges[44] + 2;
    schedule(slot_edge - 1, EVENT_ENABLE, 2, 1'b0);
    schedule(slot_edge + 4, EVENT_ENABLE, 2, 1'b1);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 43, unavailable_of(42, 1'b0), "disable seen the edge before");

    // disable seen at the edge that latches the word
    queue_idle(4);
    header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
    slot_edge = edges[44] + 2;
    schedule(slot_edge, EVENT_ENABLE, 2, 1'b0);
    drain();
    frame = take_frame(tail, header);
    expect_word(frame, 43, status_of(42, 1'b1, 1'b0, 1'b0), "disable seen at the latching edge");

    // configuration while disabled is not applied, and re-enable mid-packet waits
    void'(send_cfg(DEST_UNICAST, 42, '0, '0, '0, 1'b1, 20));
    queue_idle(4);
    header_edge = next_edge();
    header = send_page_request(42, 0, 1'b0, 1'b1, 0);
    schedule(header_edge + 2, EVENT_ENABLE, 2, 1'b1);
    drain();
    frame = take_frame(tail, header);
    expect_unavailable_page(frame, unavailable_of(42, 1'b0), "re-enabled mid-packet");

    header = send_page_request(42, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_node_page(frame, 32'hA500_026A, cfg_slice_42, cfg_chain_42, cfg_capture_42,
                     "configuration kept across disable");
  endtask

  task automatic directed_stream_return();
    logic [WordWidth-1:0] header;
    frame_record frame;
    word_queue_t payload;
    longint edges[$];

    payload = random_payload(12);
    header  = make_header(OP_STREAM, DEST_UNICAST, HookId, 1'b1, 12);
    queue_packet(header, payload, 1'b1, 30, edges);
    drain();
    frame = take_frame(hook, header);
    foreach (payload[i]) begin
      expect_word(frame, i, (payload[i] & ~HookMask) | (HookData & HookMask), "return merge");
    end
    frame = take_frame(tail, header);
    foreach (payload[i]) expect_word(frame, i, payload[i], "stream through the chain");

    header = make_header(OP_STREAM, DEST_UNICAST, 17, 1'b1, 12);
    queue_packet(header, payload, 1'b1, 30, edges);
    drain();
    frame = take_frame(hook, header);
    foreach (payload[i]) expect_word(frame, i, payload[i], "no merge for other destinations");
  endtask

  task automatic reset_mid_traffic();
    logic [WordWidth-1:0] header;
    frame_record frame;
    longint edges[$];
    longint release_edge;

    queue_packet(make_header(OP_STREAM, DEST_BROADCAST, 0, 1'b1, 40), random_payload(40), 1'b1, 10,
                 edges);
    schedule(edges[20], EVENT_RESET, 0, 1'b0);
    run(40);
    release_edge = edge_count + 2;
    schedule(release_edge, EVENT_RESET, 0, 1'b1);
    queue_packet(make_header(OP_STREAM, DEST_BROADCAST, 0, 1'b1, 6), random_payload(6), 1'b1, 0,
                 edges);
    run(30);
    tail.frames.delete();
    hook.frames.delete();

    // configuration is gone after reset
    header = send_page_request(17, 0, 1'b0, 1'b1, 20);
    drain();
    frame = take_frame(tail, header);
    expect_node_page(frame, 32'hA500_0051, '0, '0, '0, "node 17 after core reset");
  endtask

  // random traffic with random power and enable changes
  function automatic logic [WordWidth-1:0] random_cfg_slice();
    int unsigned width = $urandom_range(1, 8);
    int unsigned mode = $urandom_range(0, 3);
    int unsigned stim = $urandom_range(0, 32 - width);
    int unsigned other = (stim + width) % 32;
    logic [WordWidth-1:0] slice;
    slice = slice_word(stim, width, other, (other + width) % 32, other, mode);
    if ($urandom_range(0, 3) == 0) slice ^= 32'(1) << $urandom_range(0, 31);
    return slice;
  endfunction

  function automatic logic [WordWidth-1:0] random_cfg_chain(input logic [WordWidth-1:0] slice);
    int unsigned width = slice[8:5] == 0 ? 1 : slice[8:5];
    int unsigned chains = $urandom_range(1, 64);
    int unsigned div = (chains + width - 1) / width;
    logic [WordWidth-1:0] chain;
    if (div > 64) div = 64;
    chain = chain_word($urandom_range(1, 2000), chains, div);
    if ($urandom_range(0, 4) == 0) chain ^= 32'(1) << $urandom_range(0, 31);
    return chain;
  endfunction

  function automatic int unsigned random_dest();
    int unsigned pick = $urandom_range(0, NodeTotal + 1);
    if (pick < NodeTotal) return NodeIds[pick];
    return pick == NodeTotal ? HookId : $urandom_range(0, MaxNodeCount - 1);
  endfunction

  function automatic void random_packet();
    int unsigned choice = $urandom_range(0, 99);
    int unsigned idle_percent = $urandom_range(0, 40);
    bit trailer_ok = $urandom_range(0, 9) != 0;
    enf_dest_mode_e mode = enf_dest_mode_e'($urandom_range(0, 2));
    int unsigned dest = mode == DEST_UNICAST ? random_dest() : mode == DEST_GROUP ? $urandom_range(
        0, 15
    ) : 0;
    logic [WordWidth-1:0] slice;
    longint edges[$];

    if (choice < 20) begin
      slice = random_cfg_slice();
      void'(send_cfg(
          mode,
          dest,
          slice,
          random_cfg_chain(
              slice
          ),
          capture_word(
              $urandom_range(0, 255), $urandom_range(0, 5), $urandom_range(0, 31), 16'($urandom())
          ),
          trailer_ok,
          idle_percent
      ));
    end else if (choice < 35) begin
      void'(send_page_request(random_dest(), $urandom_range(0, 2), $urandom_range(0, 3) == 0,
                              trailer_ok, idle_percent));
    end else if (choice < 50) begin
      queue_packet(make_header(
                   OP_STATUS,
                   mode == DEST_UNICAST ? DEST_BROADCAST : mode,
                   mode == DEST_GROUP ? dest : 0,
                   1'b1,
                   SummaryLength
                   ), status_payload(0, 1'b0, SummaryLength), trailer_ok, idle_percent, edges);
    end else if (choice < 55) begin
      queue_packet(make_header(OP_STATUS, DEST_CONTROLLER, 0, 1'b1, StatusPageLength),
                   status_payload(0, 1'b1, StatusPageLength), trailer_ok, idle_percent, edges);
    end else if (choice < 80) begin
      int unsigned length = $urandom_range(2, 40);
      queue_packet(make_header(OP_STREAM, mode, dest, $urandom_range(0, 1) == 1, length),
                   random_payload(length), trailer_ok, idle_percent, edges);
    end else if (choice < 85) begin
      queue_packet(make_header(OP_CAPTURE, mode, dest, 1'b0, CaptureLength), random_payload(0),
                   trailer_ok, idle_percent, edges);
    end else if (choice < 90) begin
      queue_packet(make_header(OP_MBIST, mode, dest, 1'b0, MbistLength), random_payload(MbistLength
                   ), trailer_ok, idle_percent, edges);
    end else if (choice < 95) begin
      queue_packet(make_header(OP_REPAIR, mode, dest, 1'b0, RepairLength), random_payload(
                   RepairLength), trailer_ok, idle_percent, edges);
    end else begin
      queue_packet(make_header(OP_CTRL, DEST_CONTROLLER, 0, 1'b0, CtrlLength), random_payload(
                   CtrlLength), trailer_ok, idle_percent, edges);
    end
    if ($urandom_range(0, 3) == 0) queue_idle($urandom_range(1, 6));
  endfunction

  task automatic random_traffic(input int unsigned packets, input int unsigned resets);
    int unsigned sent;
    int unsigned reset_points[$];

    repeat (resets) reset_points.push_back($urandom_range(1, packets - 1));
    defer_headers = 1'b1;
    sent = 0;
    while (sent < packets) begin
      if (drive_queue.size() < 4) begin
        random_packet();
        sent++;
        foreach (reset_points[i]) begin
          if (reset_points[i] == sent) begin
            schedule(edge_count + 2 + $urandom_range(0, 20), EVENT_RESET, 0, 1'b0);
            schedule(edge_count + 26 + $urandom_range(0, 3), EVENT_RESET, 0, 1'b1);
          end
        end
      end

      // power and enable changes, power-on only away from headers in flight
      for (int unsigned slot = 0; slot < ModelTotal; slot++) begin
        if (!node_power_on[slot] && $urandom_range(
                0, 59
            ) == 0 && edge_count + 2 > last_header_edge + 5) begin
          schedule(edge_count + 2, EVENT_POWER, slot, 1'b1);
        end else if (node_power_on[slot] && $urandom_range(0, 599) == 0) begin
          schedule(edge_count + 2, EVENT_POWER, slot, 1'b0);
        end
        if (!regs_node_enable[slot] && $urandom_range(0, 39) == 0) begin
          schedule(edge_count + 2, EVENT_ENABLE, slot, 1'b1);
        end else if (regs_node_enable[slot] && $urandom_range(0, 499) == 0) begin
          schedule(edge_count + 2, EVENT_ENABLE, slot, 1'b0);
        end
      end
      tick();
    end

    // everything back on once the ring is quiet
    drain();
    for (int unsigned slot = 0; slot < ModelTotal; slot++) begin
      if (!node_power_on[slot]) schedule(edge_count + 2, EVENT_POWER, slot, 1'b1);
      schedule(edge_count + 2, EVENT_ENABLE, slot, 1'b1);
    end
    run(12);
    defer_headers = 1'b0;
  endtask

  initial begin
    int unsigned packets;

    if (!$value$plusargs("packets=%d", packets)) packets = 3000;

    foreach (models[slot]) begin
      models[slot] = new(slot == HookSlot ? HookId : NodeIds[slot], slot == HookSlot);
      expected_word[slot] = '0;
      node_power_on[slot] = 1'b1;
      regs_node_enable[slot] = 1'b1;
      power_on_edge[slot] = -100;
    end
    foreach (expected_ctrl[slot]) expected_ctrl[slot] = '0;
    scan_so = '0;
    mem_rdata = '0;
    mem_desc = '0;
    ring_word[0] = '0;
    ctrl_word[0] = '0;
    // a real falling edge, so every flop resets before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    edge_count = 0;
    last_header_edge = -100;
    defer_headers = 1'b0;
    window_closed = 1'b0;
    tail = new();
    hook = new();
    run(3);

    reset_with_first_word();
    directed_basic();
    directed_groups();
    directed_refusals();
    directed_back_to_back();
    directed_legality();
    directed_power();
    directed_enable();
    directed_stream_return();
    reset_mid_traffic();
    random_traffic(packets, 6);

    $display("compared %0d words, %0d literal checks, %0d commits (%0d refused)", compared_words,
             literal_checks, cfg_commits, cfg_refusals);
    $display("fills: %0d summary, %0d page, %0d unavailable, %0d return merges", status_fills,
             page_fills, unavailable_fills, return_merges);
    $display("%0d power drops, %0d loss clears, %0d deferred headers, %0d resets", power_drops,
             lost_clears, deferred_headers, reset_count);

    if (cfg_commits < 40 || cfg_refusals < 5 || status_fills < 100 || page_fills < 200 ||
        unavailable_fills < 50 || return_merges < 50 || power_drops < 8 || lost_clears < 3 ||
        reset_count < 4 || literal_checks < 150) begin
      fail("scenario counts below their minimum");
    end
    if (unspecified_hits != 0) fail("test stepped into the power-on window");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

module tb_node;
  import enf_pkg::*;
  import node_model_pkg::*;
  import enf_dv_cfg_pkg::cfg_legal;

  localparam int unsigned NodeTotal = 4;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned SummaryLength = MaxNodeCount + 1;
  localparam int unsigned NodeIds[NodeTotal] = '{0, 17, 42, 63};
  localparam int unsigned ChainLengths[NodeTotal] = '{12, 20, 7, 32};
  localparam int unsigned AbsentId = 5;
  localparam int unsigned CaptureGap = 80;
  localparam int unsigned SettleGap = SettleCycles + 4;
  localparam int unsigned CommandGap = 10;
  localparam int unsigned FirstWordEdge = 8;
  localparam int unsigned FirstAccessEdge = 2;
  localparam int unsigned SchedCap = 4;
  localparam int unsigned MemorySlot = 1;
  localparam int unsigned RandomMemorySlots[2] = '{1, 3};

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

  typedef struct {
    enf_ring_word_t word;
    logic [3:0]     opcode;
  } queued_word_t;

  typedef struct {
    bit                   valid;
    int unsigned          register;
    logic [WordWidth-1:0] data;
    logic [WordWidth-1:0] value[$];
    logic [WordWidth-1:0] care[$];
    logic [WordWidth-1:0] seen;
  } pending_read_t;

  typedef struct {
    longint         edge_number;
    enf_ctrl_word_t access;
  } timed_access_t;

  // a command error that a read of page 4 word 1 shows from a given cycle on
  typedef struct {
    longint     cycle;
    logic [3:0] code;
  } error_step_t;

  typedef struct {
    logic [WordWidth-1:0] slice;
    logic [WordWidth-1:0] chain;
    logic [WordWidth-1:0] capture;
    bit valid;
    bit error;
    string what;
  } legality_case_t;

  // captured packet at the tail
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
  logic node_power_on[NodeTotal];
  logic regs_node_enable[NodeTotal];

  logic [NodeTotal-1:0][2:0] node_sched_request;
  logic [NodeTotal-1:0][2:0] sched_grant;
  int unsigned sched_pointer;
  logic [NodeTotal-1:0] node_regs_irq;
  logic [NodeTotal-1:0][ChainCount-1:0] scan_si;
  logic [NodeTotal-1:0] scan_en;
  logic [NodeTotal-1:0] cg_en;
  enf_mem_req_t [NodeTotal-1:0][MemPerNode-1:0] mem_req;
  enf_repair_reg_t [NodeTotal-1:0][MemPerNode-1:0] mem_repair;
  logic [NodeTotal-1:0][ChainCount-1:0] scan_so;
  logic [NodeTotal-1:0][MemPerNode-1:0][MemDataWidth-1:0] mem_rdata;
  enf_mem_desc_t [NodeTotal-1:0][MemPerNode-1:0] mem_desc;

  // reference and checks
  node_model models[NodeTotal];
  enf_ring_word_t expected_word[NodeTotal];
  logic [WordWidth-1:0] expected_care[NodeTotal];
  enf_ctrl_word_t expected_ctrl[NodeTotal];
  bit ctrl_data_care[NodeTotal];
  bit ctrl_error_care[NodeTotal];
  pending_read_t pending[NodeTotal];
  pending_read_t peek[NodeTotal];
  pending_read_t deferred_peek[NodeTotal];
  enf_ctrl_word_t deferred[NodeTotal];
  bit deferred_valid[NodeTotal];
  bit commit_taken[NodeTotal];
  int window_cycle[NodeTotal];
  int unsigned window_accesses[3];
  int unsigned window_answers[3];
  longint unsigned compared_words;
  int unsigned literal_checks;
  int unsigned reset_count;
  int unsigned deferred_headers;
  int unsigned ctrl_reads;
  int unsigned ctrl_writes;
  int unsigned ctrl_broadcasts;
  int unsigned ctrl_merges;
  int unsigned ctrl_errors;
  int unsigned ctrl_unanswered;
  int unsigned ctrl_first_accesses;
  int unsigned ctrl_partition_answers;
  int unsigned ctrl_partition_taken;
  int unsigned irq_checks;
  int unsigned repair_checks;
  enf_dv_pkg::enf_mem_context memory_context;
  bit collect_reads;
  enf_ctrl_word_t read_log[$];
  longint last_mbist_edge;
  int unsigned held_repair_accesses;

  // testbench chains behind scan_si and scan_so
  logic [31:0] env_chain[NodeTotal][ChainCount];
  bit env_pulse[NodeTotal];
  bit env_shift[NodeTotal];
  logic [ChainCount-1:0] env_si[NodeTotal];
  int unsigned env_shifts;
  int unsigned env_captures;

  // stimulus
  queued_word_t drive_queue[$];
  enf_ctrl_word_t ctrl_queue[$];
  tb_event_t events[$];
  longint edge_count;
  longint release_edge;
  longint last_header_edge;
  logic [WordWidth-1:0] last_header;
  longint cfg_trailer_edge;
  int unsigned cfg_trailer_offset;
  int unsigned aimed_commits;
  int unsigned broadcasts_at_off;
  longint last_partition_broadcast;
  int unsigned window_headers;
  longint last_command_edge;
  longint last_stream_edge;
  longint stream_queue_edge;
  longint capture_queue_edge;
  longint power_on_edge[NodeTotal];
  longint last_effect_edge;
  bit defer_headers;
  bit short_captures;
  enf_dest_mode_e last_pattern_mode;
  int unsigned last_pattern_dest;
  bit stream_open;
  bit scan_packet_open;
  bit ctrl_traffic;
  frame_collector tail;
  logic [WordWidth-1:0] intent[NodeTotal][3];
  int unsigned pattern_counter;
  logic [PatternIdWidth-1:0] intent_loaded[NodeTotal];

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
        .sched_node_grant  (sched_grant[node]),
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

  enf_sram_model #(
      .NODE_COUNT(NodeTotal)
  ) u_sram (
      .clk       (clk),
      .mem_req   (mem_req),
      .mem_repair(mem_repair),
      .mem_rdata (mem_rdata),
      .mem_desc  (mem_desc)
  );

  // scheduler with a cap of four lanes and a round-robin pointer
  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned used;
    int unsigned slot;
    if (!rst_n) begin
      sched_grant   <= '0;
      sched_pointer <= 0;
    end else begin
      used = 0;
      for (int unsigned node = 0; node < NodeTotal; node++) begin
        used += sched_grant[node];
        if (sched_grant[node] != '0 && node_sched_request[node] == '0) sched_grant[node] <= '0;
      end
      for (int unsigned step = 0; step < NodeTotal; step++) begin
        slot = (sched_pointer + step) % NodeTotal;
        if (node_sched_request[slot] != '0 && sched_grant[slot] == '0) begin
          if (used + (node_sched_request[slot] < SchedCap ? node_sched_request[slot] : SchedCap) <=
              SchedCap) begin
            sched_grant[slot] <= node_sched_request[slot] < SchedCap ? node_sched_request[slot] :
                3'(SchedCap);
            sched_pointer <= (slot + 1) % NodeTotal;
          end
          break;
        end
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // the SRAM models lose their content with the model's copy, on a partition or core reset
  function automatic void memory_content();
    foreach (models[slot]) begin
      if (models[slot].memories == null || !models[slot].memories.content_cleared) continue;
      for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
        if (u_sram.array[slot][memory] == null) continue;
        foreach (u_sram.array[slot][memory].lines[i]) u_sram.array[slot][memory].lines[i] = '0;
      end
      models[slot].memories.content_cleared = 1'b0;
    end
  endfunction

  // the bench is a class, because verilator inlines every task of a module into its caller
  class node_bench;

    // packet building
    function logic [WordWidth-1:0] make_header(input enf_opcode_e opcode,
                                               input enf_dest_mode_e mode, input int unsigned dest,
                                               input bit ret, input int unsigned length);
      enf_header_t header;
      header.opcode = opcode;
      header.dest_mode = mode;
      header.dest = 6'(dest);
      header.ret = ret;
      header.reserved = '0;
      header.length = LengthWidth'(length);
      return header;
    endfunction

    function logic [WordWidth-1:0] slice_word(
        input int unsigned stim, input int unsigned width, input int unsigned exp_offset,
        input int unsigned mask_offset, input int unsigned ret_offset, input int unsigned mode);
      return {6'd0, 2'(mode), 5'(ret_offset), 5'(mask_offset), 5'(exp_offset), 4'(width), 5'(stim)};
    endfunction

    function logic [WordWidth-1:0] chain_word(input int unsigned length, input int unsigned chains,
                                              input int unsigned div);
      return {2'd0, 7'(div), 7'(chains), 16'(length)};
    endfunction

    function logic [WordWidth-1:0] capture_word(
        input int unsigned settle, input int unsigned pulses, input int unsigned spacing,
        input logic [GroupCount-1:0] groups);
      return {groups, 5'(spacing), 3'(pulses), 8'(settle)};
    endfunction

    function enf_ring_word_t ring(input enf_kind_e kind, input logic [WordWidth-1:0] data,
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
    function longint next_edge();
      return edge_count + 2 + longint'(drive_queue.size());
    endfunction

    function void push_word(input enf_ring_word_t word, input logic [3:0] opcode);
      queued_word_t item;
      item.word   = word;
      item.opcode = opcode;
      drive_queue.push_back(item);
    endfunction

    function void queue_idle(input int unsigned count);
      repeat (count) push_word('0, '0);
    endfunction

    function void idle_until(input longint edge_number);
      while (next_edge() < edge_number) queue_idle(1);
    endfunction

    // returns the node 0 edge of every word, header first and trailer last
    function void queue_packet(input logic [WordWidth-1:0] header, input word_queue_t payload,
                               input bit trailer_ok, input int unsigned idle_percent,
                               output longint edges[$]);
      logic [WordWidth-1:0] crc;
      enf_source_e source;
      logic [3:0] opcode;
      opcode = header[31:28];
      source = enf_source_e'($urandom_range(0, 2));
      edges.delete();

      // capture sequences and result settling need their gaps before the next header, except
      // that random traffic also sends packets into the capture window
      if (short_captures && $urandom_range(0, 1) == 0) begin
        idle_until(capture_queue_edge + $urandom_range(0, CaptureGap / 2));
      end else begin
        idle_until(capture_queue_edge + CaptureGap);
      end
      if (opcode == OP_STATUS || opcode == OP_REPAIR) idle_until(stream_queue_edge + SettleGap);

      crc = crc32_word(CrcInit, header);
      edges.push_back(next_edge());
      push_word(ring(KIND_HEADER, header, 1'b0, source), opcode);
      foreach (payload[i]) begin
        while ($urandom_range(0, 99) < idle_percent) queue_idle(1);
        crc = crc32_word(crc, payload[i]);
        edges.push_back(next_edge());
        push_word(ring(KIND_PAYLOAD, payload[i], 1'b0, source), opcode);
      end
      while ($urandom_range(0, 99) < idle_percent) queue_idle(1);
      edges.push_back(next_edge());
      push_word(ring(KIND_TRAILER, trailer_ok ? crc ^ CrcFinalXor : crc, trailer_ok, source),
                opcode);
      if (opcode == OP_STREAM) stream_queue_edge = next_edge();
      if (opcode == OP_CAPTURE) capture_queue_edge = next_edge();
    endfunction

    function word_queue_t random_payload(input int unsigned length);
      word_queue_t payload;
      repeat (length) payload.push_back($urandom());
      return payload;
    endfunction

    function word_queue_t status_payload(input int unsigned page, input bit clear,
                                         input int unsigned length);
      word_queue_t payload;
      payload = random_payload(length);
      payload[0] = {clear, 27'($urandom()), 4'(page)};
      return payload;
    endfunction

    // events are applied before the word that the same edge latches
    function void schedule(input longint edge_number, input event_kind_e kind,
                           input int unsigned slot, input bit value);
      tb_event_t item;
      if (edge_number <= edge_count + 1) begin
        fail($sformatf("event for edge %0d scheduled too late at edge %0d", edge_number, edge_count
             ));
      end
      item.edge_number = edge_number;
      item.kind = kind;
      item.slot = slot;
      item.value = value;
      events.push_back(item);
    endfunction

    function void apply_events();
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
              ctrl_queue.delete();
              reset_count++;
            end else begin
              release_edge = edge_count + 1;
              for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
                if (node_power_on[slot]) power_on_edge[slot] = edge_count + 1;
              end
            end
          end
        endcase
      end
      events = later;
    endfunction

    function bit in_power_on_window(input longint edge_number);
      foreach (power_on_edge[slot]) begin
        if (edge_number + slot >= power_on_edge[slot] + 2 &&
            edge_number + slot <= power_on_edge[slot] + 4) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A header that addresses a node inside its power-on window is held back, because the node may
    // take the packet or not and often shows which only much later. A node that the header does not
    // address acts the same either way.
    function bit header_blocked(input longint edge_number, input logic [WordWidth-1:0] data);
      enf_header_t header;
      longint reach;
      header = enf_header_t'(data);
      for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
        reach = edge_number + slot;
        if (reach < power_on_edge[slot] + 2 || reach > power_on_edge[slot] + 4) continue;
        if (header.dest_mode == DEST_CONTROLLER) continue;
        if (header.dest_mode == DEST_UNICAST && int'(header.dest) != NodeIds[slot]) continue;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit command_opcode(input logic [3:0] opcode);
      return opcode == OP_CFG || opcode == OP_CAPTURE || opcode == OP_MBIST || opcode == OP_REPAIR;
    endfunction

    function void drive_next();
      enf_ring_word_t word;
      enf_ctrl_word_t access;
      logic [3:0] opcode;
      word   = '0;
      opcode = '0;
      if (rst_n && edge_count + 1 >= release_edge + FirstWordEdge && drive_queue.size() != 0) begin
        if (defer_headers && drive_queue[0].word.valid && drive_queue[0].word.kind == KIND_HEADER &&
            header_blocked(
                edge_count + 1, drive_queue[0].word.data
            )) begin
          deferred_headers++;
        end else begin
          word   = drive_queue[0].word;
          opcode = drive_queue[0].opcode;
          void'(drive_queue.pop_front());
        end
      end
      if (word.valid && word.kind == KIND_HEADER) begin
        if (in_power_on_window(edge_count + 1)) window_headers++;
        last_header_edge = edge_count + 1;
        last_header = word.data;
        stream_open = opcode == OP_STREAM;
        scan_packet_open = opcode == OP_STREAM || opcode == OP_CAPTURE;
      end
      if (word.valid && word.kind == KIND_TRAILER) scan_packet_open = 1'b0;
      if (word.valid && word.kind == KIND_TRAILER && command_opcode(opcode)) begin
        last_command_edge = edge_count + 1;
      end
      if (word.valid && word.kind == KIND_TRAILER && opcode == OP_STREAM) begin
        last_stream_edge = edge_count + 1;
      end
      if (word.valid && opcode == OP_MBIST) last_mbist_edge = edge_count + 1;
      ring_word[0] = word;

      access = '0;
      if (rst_n && edge_count + 1 >= release_edge + FirstAccessEdge) begin
        if (edge_count + 1 == release_edge + FirstAccessEdge) begin
          ctrl_queue.delete();
          ctrl_queue.push_back(first_access());
          ctrl_first_accesses++;
        end
        if (ctrl_queue.size() != 0) access = ctrl_queue.pop_front();
        if (!access.valid && ctrl_traffic) access = aimed_commit(word, opcode);
        if (ctrl_queue.size() == 0 && ctrl_traffic) random_access();
        if (access.valid) begin
          unique case (access.op)
            CTRL_RING_READ: ctrl_reads++;
            CTRL_RING_WRITE: ctrl_writes++;
            CTRL_RING_BCAST: ctrl_broadcasts++;
            default: ctrl_merges++;
          endcase
        end
      end
      ctrl_word[0] = access;
      if (access.valid && access.op == CTRL_RING_BCAST && node_model::register_part(access.addr) == 2)
      begin
        last_partition_broadcast = edge_count;
      end
      peek_one(0, access);
    endfunction

    // A CFG_COMMIT write driven beside a header meets it at every node, because both rings have one
    // register per node. Driven beside a good CFG trailer, or one or two cycles after it, the write
    // loses to the packet, is lost to it, or follows it. No write is aimed into a STREAM or CAPTURE
    // packet after its header, where the configuration that the packet runs under is not given.
    function enf_ctrl_word_t aimed_commit(input enf_ring_word_t word, input logic [3:0] opcode);
      enf_header_t header;
      int unsigned offset;
      int unsigned node;
      bit aim;
      bit broadcast;
      if (word.valid && word.kind == KIND_TRAILER && opcode == OP_CFG && word.trailer_ok) begin
        cfg_trailer_edge = edge_count + 1;
        cfg_trailer_offset = $urandom_range(0, 7);
      end
      offset = int'(edge_count + 1 - cfg_trailer_edge);
      aim = cfg_trailer_edge >= 0 && offset == cfg_trailer_offset && offset <= 2;
      if (!aim) aim = word.valid && word.kind == KIND_HEADER && $urandom_range(0, 23) == 0;
      if (!aim || edge_count < last_stream_edge + SettleGap) return '0;
      if (scan_packet_open && !(word.valid && word.kind == KIND_HEADER)) return '0;
      if (word.valid && word.kind == KIND_TRAILER && (opcode == OP_STREAM || opcode == OP_CAPTURE)) begin
        return '0;
      end
      foreach (models[slot]) if (edge_count < models[slot].capture_done + 4) return '0;

      // the node of a unicast header, else any node or every node
      header = enf_header_t'(last_header);
      if (header.dest_mode == DEST_UNICAST && $urandom_range(0, 3) != 0) node = header.dest;
      else node = NodeIds[$urandom_range(0, NodeTotal-1)];
      aimed_commits++;
      broadcast = $urandom_range(0, 3) == 0 && !power_on_near();

      // later patterns are shaped for the staged configuration
      foreach (models[slot]) begin
        if (broadcast || NodeIds[slot] == node) intent[slot] = models[slot].cfg_stage;
      end
      return make_access(broadcast ? CTRL_RING_BCAST : CTRL_RING_WRITE, node, 11,
                         {$urandom()} | 32'd1);
    endfunction

    // control-ring stimulus
    function enf_ctrl_word_t make_access(input enf_ctrl_ring_op_e op, input int unsigned node,
                                         input int unsigned addr, input logic [WordWidth-1:0] data);
      enf_ctrl_word_t access;
      access = '0;
      access.valid = 1'b1;
      access.requester = enf_ctrl_requester_e'($urandom_range(0, 1));
      access.op = op;
      access.node = 6'(node);
      access.addr = 7'(addr);
      access.data = data;
      return access;
    endfunction

    function enf_ctrl_word_t first_access();
      return make_access(CTRL_RING_READ, NodeIds[$urandom_range(0, NodeTotal-1)],
                         $urandom_range(0, 1), $urandom());
    endfunction

    function int unsigned slot_of(input int unsigned node);
      foreach (NodeIds[slot]) if (NodeIds[slot] == node) return slot;
      return NodeTotal;
    endfunction

    // data-ring commands and stream trailers near an access make its order at the node uncertain
    function bit command_near(input bit with_stream);
      if (edge_count < last_command_edge + CommandGap) return 1'b1;
      if (with_stream && stream_open) return 1'b1;
      foreach (models[slot]) if (edge_count < models[slot].capture_done + 4) return 1'b1;
      if (with_stream && edge_count < last_stream_edge + SettleGap) return 1'b1;
      for (int unsigned i = 0; i < drive_queue.size() && i < CommandGap; i++) begin
        if (drive_queue[i].word.valid && command_opcode(drive_queue[i].opcode)) return 1'b1;
        if (with_stream && drive_queue[i].word.valid && drive_queue[i].opcode == OP_STREAM) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A partition in its power-on window may take a write or not, and the one error bit of a
    // broadcast hides its answer behind an error from a node upstream. Powered-off partitions
    // answer with the error bit and take nothing, which the reference predicts.
    function bit power_on_near();
      foreach (models[slot]) if (edge_count < power_on_edge[slot] + PowerWindow) return 1'b1;
      foreach (events[i]) if (events[i].kind == EVENT_POWER && events[i].value) return 1'b1;
      return 1'b0;
    endfunction

    function int unsigned random_register(input bit write);
      int unsigned pick = $urandom_range(0, 99);
      if (pick < 8) return 0;
      if (pick < 16) return write ? 2 : 1;
      if (pick < 24) return $urandom_range(2, 5);
      if (pick < 28) return $urandom_range(6, 7);
      if (pick < 40) return $urandom_range(8, 10);
      if (pick < 50) return write ? 11 : $urandom_range(11, 13);
      if (pick < 58) return write ? 12 : $urandom_range(14, 15);
      if (pick < 78) return $urandom_range(16, 31);
      if (pick < 82) return $urandom_range(32, 63);
      return $urandom_range(64, 127);
    endfunction

    function logic [WordWidth-1:0] random_action();
      if ($urandom_range(0, 9) == 0) return $urandom();
      if ($urandom_range(0, 9) == 0) return 32'($urandom_range(4, 15));
      return 32'($urandom_range(0, 3));
    endfunction

    function logic [WordWidth-1:0] write_data(input int unsigned register);
      logic [WordWidth-1:0] cfg[3];
      case (register)
        0: return {$urandom()} & 32'hFFFF_FEFF | ($urandom_range(0, 1) << 9);
        3: return $urandom();
        8, 9, 10: begin
          random_cfg(cfg);
          return cfg[register-8];
        end
        11: return {$urandom()} & ~32'd1 | 32'($urandom_range(0, 3) != 0);
        12: return random_action();
        default: return $urandom();
      endcase
    endfunction

    function void random_access();
      int unsigned pick;
      int unsigned node;
      int unsigned register;
      logic [WordWidth-1:0] data;
      enf_ctrl_ring_op_e op;
      bit effect;

      if ($urandom_range(0, 99) >= 30) return;
      pick = $urandom_range(0, 99);
      node = $urandom_range(0, 9) == 0 ? AbsentId : NodeIds[$urandom_range(0, NodeTotal-1)];
      if (pick < 45) begin
        op = CTRL_RING_READ;
        register = random_register(1'b0);
        data = $urandom();
      end else if (pick < 80) begin
        op = pick < 70 ? CTRL_RING_WRITE : CTRL_RING_BCAST;
        register = random_register(1'b1);
        data = write_data(register);
      end else begin
        op = CTRL_RING_MERGE;
        register = $urandom_range(0, 127);
        data = {
          21'($urandom()), $urandom_range(0, 3) == 0, $urandom_range(0, 1) == 1, 9'($urandom())
        };
      end

      // writes whose order against a packet or a power change is not fixed are sent as reads
      effect = op == CTRL_RING_MERGE ||
          (op != CTRL_RING_READ && (register == 0 || register == 5 || (register >= 8 && register <= 13)));
      if (op == CTRL_RING_BCAST && node_model::register_part(register) == 2 && power_on_near()) begin
        op = CTRL_RING_READ;
      end
      if (effect && command_near(
              op != CTRL_RING_MERGE && ((register == 12 && data == 3) || register == 11)
          )) begin
        op = CTRL_RING_READ;
      end
      if ((op == CTRL_RING_MERGE || op != CTRL_RING_READ && (register == 5 || register == 13)) &&
          (op == CTRL_RING_BCAST || node == NodeIds[RandomMemorySlots[0]] ||
           node == NodeIds[RandomMemorySlots[1]]) && memory_session_near()) begin
        op = CTRL_RING_READ;
        held_repair_accesses++;
      end
      ctrl_queue.push_back(make_access(op, node, register, data));
      if (effect && op != CTRL_RING_READ) last_effect_edge = edge_count;
      if (op == CTRL_RING_BCAST && node_model::register_part(register) == 2) begin
        last_partition_broadcast = edge_count;
      end

      // a second action right behind the first, a clear of results only where a first could be one
      if (op != CTRL_RING_READ && register == 12 && $urandom_range(0, 3) == 0) begin
        data = random_action() & 32'h3;
        if (data == 3 && command_near(1'b1)) data = 32'd2;
        ctrl_queue.push_back(make_access(op, node, register, data));
      end
    endfunction

    // reference step for the rising edge just taken
    function void ctrl_step(input int unsigned slot, input enf_ctrl_word_t in_word,
                            input bit in_data_care, input bit in_error_care);
      node_model node = models[slot];
      enf_ctrl_word_t word;
      int part;
      bit error;
      bit unsure;

      word = in_word;
      ctrl_data_care[slot] = in_data_care;
      ctrl_error_care[slot] = in_error_care;
      pending[slot].valid = 1'b0;
      expected_ctrl[slot] = word;
      if (!word.valid) return;
      if (word.op != CTRL_RING_BCAST && int'(word.node) != node.id) return;
      word.response = 1'b1;
      if (node.trace) begin
        node.note($sformatf(
                  "access %s register %02h data %h at %0d",
                  word.op.name(),
                  word.addr,
                  word.data,
                  edge_count
                  ));
      end

      if (word.op == CTRL_RING_MERGE) begin
        node.merge(word.addr, word.data, edge_count);
        expected_ctrl[slot] = word;
        return;
      end

      // a partition leaving reset may answer either way, and its own response bit tells which,
      // so the answer is settled once the node's output is seen
      part   = node_model::register_part(word.addr);
      error  = part == 0 || (part == 2 && node.partition_off);
      if (word.op == CTRL_RING_BCAST && part == 2 && node.partition_off) broadcasts_at_off++;
      unsure = part == 2 && node.partition_unsure(edge_count);
      if (unsure && word.op != CTRL_RING_BCAST) begin
        window_cycle[slot] = int'(edge_count - 1 - power_on_edge[slot]);
        deferred[slot] = word;
        deferred_peek[slot] = peek[slot];
        deferred_valid[slot] = 1'b1;
        ctrl_data_care[slot] = 1'b0;
        ctrl_error_care[slot] = 1'b0;
        expected_ctrl[slot] = word;
        return;
      end
      answer(slot, word, error, unsure);
    endfunction

    function void answer(input int unsigned slot, input enf_ctrl_word_t in_word, input bit error,
                         input bit unsure);
      node_model node = models[slot];
      enf_ctrl_word_t word;
      logic [WordWidth-1:0] value;
      logic [WordWidth-1:0] care;

      word = in_word;
      word.error = word.error | error;
      if (unsure) ctrl_error_care[slot] = 1'b0;
      else if (error) ctrl_error_care[slot] = 1'b1;

      if (word.op == CTRL_RING_READ) begin
        if (error) begin
          word.data = '0;
          ctrl_data_care[slot] = !unsure;
        end else begin
          pending[slot].valid = 1'b1;
          pending[slot].register = word.addr;
          pending[slot].data = word.data;
          pending[slot].value.delete();
          pending[slot].care.delete();
          value = '0;
          care  = '0;
          if (peek[slot].valid && peek[slot].register == word.addr &&
              peek[slot].data == word.data) begin
            value = peek[slot].value[0];
            care  = peek[slot].care[0];
          end else begin
            fail($sformatf(
                 "edge %0d node %0d read of %02h has no value for its cycle",
                 edge_count,
                 NodeIds[slot],
                 word.addr
                 ));
          end
          if (unsure) care = '0;
          pending[slot].value.push_back(value);
          pending[slot].care.push_back(care);
          word.data = value;
          ctrl_data_care[slot] = 1'b1;
        end
      end else if (!error && !(word.addr == 7'd11 && commit_taken[slot])) begin
        node.register_write(word.addr, word.data, edge_count);
      end
      expected_ctrl[slot] = word;
    endfunction

    // the answers of partitions leaving reset, from the response bits that the nodes gave
    function void settle_answers();
      bit any;
      any = 1'b0;
      for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
        if (!deferred_valid[slot]) continue;
        deferred_valid[slot] = 1'b0;
        any = 1'b1;
        ctrl_data_care[slot] = 1'b1;
        ctrl_error_care[slot] = 1'b1;
        ctrl_partition_answers++;
        if (ctrl_word[slot+1].error !== 1'b1) ctrl_partition_taken++;
        if (window_cycle[slot] >= 1 && window_cycle[slot] <= 3) begin
          window_accesses[window_cycle[slot]-1]++;
          if (ctrl_word[slot+1].error !== 1'b1) window_answers[window_cycle[slot]-1]++;
        end else begin
          fail($sformatf("edge %0d node %0d access in cycle e+%0d after power-on taken as undecided",
                         edge_count, NodeIds[slot], window_cycle[slot]));
        end
        peek[slot] = deferred_peek[slot];
        answer(slot, deferred[slot], ctrl_word[slot+1].error === 1'b1, 1'b0);
      end
      if (any) peek_reads();
    endfunction

    // a read returns the register as it is in the cycle in which the access reaches the node
    function void resolve_reads();
      for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
        if (!pending[slot].valid) continue;
        if (models[slot].trace) begin
          models[slot].note($sformatf(
                            "read %02h at %0d saw %h, expected %h care %h",
                            pending[slot].register,
                            edge_count - 1,
                            pending[slot].seen,
                            pending[slot].value[0],
                            pending[slot].care[0]
                            ));
        end
        if (((pending[slot].seen ^ pending[slot].value[0]) & pending[slot].care[0]) != '0) begin
          fail($sformatf(
               "edge %0d node %0d register %02h (data %h) read %h, expected %h care %h",
               edge_count - 1,
               NodeIds[slot],
               pending[slot].register,
               pending[slot].data,
               pending[slot].seen,
               pending[slot].value[0],
               pending[slot].care[0]
               ));
        end
        expected_ctrl[slot].data = pending[slot].seen;
        pending[slot].valid = 1'b0;
      end
    endfunction

    // register value in the cycle in which the word is at the node's input
    function void peek_one(input int unsigned slot, input enf_ctrl_word_t word);
      logic [WordWidth-1:0] care;
      logic [WordWidth-1:0] value;
      peek[slot].valid = 1'b0;
      if (!word.valid || word.op != CTRL_RING_READ || int'(word.node) != models[slot].id) return;
      if (node_model::register_part(word.addr) == 0) return;
      value = models[slot].register_value(word.addr, word.data, edge_count, care);
      peek[slot].valid = 1'b1;
      peek[slot].register = word.addr;
      peek[slot].data = word.data;
      peek[slot].value = '{value};
      peek[slot].care = '{care};
    endfunction

    function void peek_reads();
      for (int unsigned slot = 1; slot < NodeTotal; slot++) peek_one(slot, expected_ctrl[slot-1]);
    endfunction

    // CFG_COMMIT writes that the partition answers for certain act before the word of their edge.
    // One in a partition leaving reset is applied once its response bit is seen, after the word,
    // which is safe because headers that address the node are kept away from those edges.
    function void early_commits();
      enf_ctrl_word_t access;
      foreach (models[slot]) begin
        access = slot == 0 ? ctrl_word[0] : expected_ctrl[slot-1];
        commit_taken[slot] = 1'b0;
        if (!access.valid || access.addr != 7'd11 || !access.data[0]) continue;
        if (!(access.op == CTRL_RING_BCAST ||
              (access.op == CTRL_RING_WRITE && int'(access.node) == models[slot].id))) begin
          continue;
        end
        if (models[slot].partition_off || models[slot].partition_unsure(edge_count)) continue;
        models[slot].register_write(11, access.data, edge_count);
        commit_taken[slot] = 1'b1;
      end
    endfunction

    function void model_edge();
      enf_ring_word_t in_word;
      logic [WordWidth-1:0] care;
      if (!rst_n) begin
        foreach (models[slot]) begin
          models[slot].reset();
          expected_word[slot] = '0;
          expected_care[slot] = '1;
          expected_ctrl[slot] = '0;
          ctrl_data_care[slot] = 1'b1;
          ctrl_error_care[slot] = 1'b1;
          pending[slot].valid = 1'b0;
          peek[slot].valid = 1'b0;
          deferred_valid[slot] = 1'b0;
        end
        return;
      end

      foreach (models[slot]) begin
        models[slot].begin_edge(node_power_on[slot], regs_node_enable[slot], edge_count);
      end
      early_commits();
      for (int slot = NodeTotal - 1; slot >= 0; slot--) begin
        in_word = slot == 0 ? ring_word[0] : expected_word[slot-1];
        care = slot == 0 ? '1 : expected_care[slot-1];
        expected_word[slot] = models[slot].step(in_word, edge_count, care);
        expected_care[slot] = care;
      end
      foreach (models[slot]) models[slot].memory_edge(edge_count);
      resolve_reads();
      for (int slot = NodeTotal - 1; slot >= 0; slot--) begin
        if (slot == 0) ctrl_step(0, ctrl_word[0], 1'b1, 1'b1);
        else
          ctrl_step(slot, expected_ctrl[slot-1], ctrl_data_care[slot-1], ctrl_error_care[slot-1]);
      end
      peek_reads();
    endfunction

    function void compare_outputs();
      enf_ring_word_t seen;
      enf_ring_word_t expected;
      enf_ctrl_word_t seen_ctrl;
      enf_ctrl_word_t expected_ctrl_word;
      int line;
      for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
        compared_words++;
        seen = ring_word[slot+1];
        expected = expected_word[slot];
        seen.data &= expected_care[slot];
        expected.data &= expected_care[slot];
        if (seen !== expected) begin
          fail($sformatf(
               "edge %0d node %0d out %h expected %h care %h",
               edge_count,
               NodeIds[slot],
               ring_word[slot+1],
               expected_word[slot],
               expected_care[slot]
               ));
        end

        seen_ctrl = ctrl_word[slot+1];
        expected_ctrl_word = expected_ctrl[slot];
        if (pending[slot].valid) pending[slot].seen = seen_ctrl.data;
        if (pending[slot].valid || !ctrl_data_care[slot]) begin
          seen_ctrl.data = '0;
          expected_ctrl_word.data = '0;
        end
        if (!ctrl_error_care[slot]) begin
          seen_ctrl.error = 1'b0;
          expected_ctrl_word.error = 1'b0;
        end
        if (seen_ctrl !== expected_ctrl_word) begin
          fail($sformatf(
               "edge %0d node %0d control word %h expected %h",
               edge_count,
               NodeIds[slot],
               ctrl_word[slot+1],
               expected_ctrl[slot]
               ));
        end
        if (rst_n && ctrl_word[slot+1].valid && ctrl_word[slot+1].response &&
            ctrl_word[slot+1].error && (slot == NodeTotal - 1)) begin
          ctrl_errors++;
        end
        if (rst_n && slot == NodeTotal - 1 && ctrl_word[slot+1].valid &&
            !ctrl_word[slot+1].response) begin
          ctrl_unanswered++;
        end

        // sessions of nodes with memories, cycle by cycle
        if (models[slot].memories != null) begin
          if (rst_n) memory_cycle(slot);
        end else if (!models[slot].mbist_unmodeled && (node_sched_request[slot] !== '0 ||
                                                        mem_req[slot] !== '0)) begin
          fail($sformatf("edge %0d node %0d memory test outputs not idle", edge_count, NodeIds[slot]
               ));
        end

        // repair registers at the edge of an action, and once a merge has had time to reach the port
        if (!rst_n || edge_count == models[slot].repair_change_edge + 3 ||
            (edge_count == models[slot].repair_check_edge || edge_count % 64 == 0) &&
            edge_count >= models[slot].repair_change_edge + 3) begin
          for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
            repair_checks++;
            if (mem_repair[slot][memory] !== (rst_n ? models[slot].repair_reg(memory) : '0)) begin
              fail($sformatf(
                   "edge %0d node %0d repair register %0d is %h, expected %h",
                   edge_count,
                   NodeIds[slot],
                   memory,
                   mem_repair[slot][memory],
                   models[slot].repair_reg(
                       memory
                   )
                   ));
            end
          end
        end

        // interrupt line
        line = rst_n ? models[slot].irq_line(edge_count) : 0;
        if (line >= 0) begin
          irq_checks++;
          if (node_regs_irq[slot] !== 1'(line)) begin
            fail($sformatf(
                 "edge %0d node %0d interrupt line %b, expected %0d",
                 edge_count,
                 NodeIds[slot],
                 node_regs_irq[slot],
                 line
                 ));
          end
        end

        // a partition held in reset drives no scan output
        if (rst_n && models[slot].power_history[4:2] == '0 &&
            (scan_en[slot] !== 1'b0 || cg_en[slot] !== 1'b0 || scan_si[slot] !== '0)) begin
          fail($sformatf(
               "edge %0d node %0d scan outputs active while powered off", edge_count, NodeIds[slot]
               ));
        end
      end
    endfunction

    function void memory_cycle(input int unsigned slot);
      enf_mem_req_t requests[MemPerNode];
      foreach (requests[m]) requests[m] = mem_req[slot][m];
      models[slot].memory_cycle(edge_count, sched_grant[slot], node_sched_request[slot], requests);
    endfunction

    // a merge, REPAIR_CLEAR or STORE_REMOVE would change the repair that a session runs under
    function bit memory_session_near();
      if (memory_context == null) return 1'b0;
      foreach (models[slot]) if (models[slot].memories != null && models[slot].memories.open)
        return 1'b1;
      foreach (drive_queue[i]) if (drive_queue[i].opcode == OP_MBIST) return 1'b1;
      return edge_count < last_mbist_edge + 2 * NodeTotal + 8;
    endfunction

    // chain models: the pulse of a cycle with cg_en high rises at the edge that ends it
    function void chain_env();
      for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
        if (env_pulse[slot]) begin
          for (int unsigned chain = 0; chain < ChainCount; chain++) begin
            if (env_shift[slot])
              env_chain[slot][chain] = {env_chain[slot][chain][30:0], env_si[slot][chain]};
            else env_chain[slot][chain] = ~env_chain[slot][chain];
          end
          if (env_shift[slot]) env_shifts++;
          else env_captures++;
        end
        for (int unsigned chain = 0; chain < ChainCount; chain++) begin
          scan_so[slot][chain] = env_chain[slot][chain][ChainLengths[slot]-1];
        end
        env_pulse[slot] = cg_en[slot] === 1'b1;
        env_shift[slot] = scan_en[slot] === 1'b1;
        env_si[slot] = scan_si[slot];
      end
    endfunction

    task tick();
      @(posedge clk);
      edge_count++;
      model_edge();
      @(negedge clk);
      enf_tb_pkg::cycle_count++;
      settle_answers();
      chain_env();
      compare_outputs();
      memory_content();
      tail.collect(ring_word[NodeTotal], rst_n);
      if (collect_reads && rst_n && ctrl_word[NodeTotal].valid &&
          ctrl_word[NodeTotal].op == CTRL_RING_READ) begin
        read_log.push_back(ctrl_word[NodeTotal]);
      end
      apply_events();
      drive_next();
    endtask

    task run(input int unsigned cycles);
      repeat (cycles) tick();
    endtask

    task drain();
      while (drive_queue.size() != 0 || events.size() != 0 || ctrl_queue.size() != 0) tick();
      run(NodeTotal + 4);
    endtask

    // literal checks on packets that left the chain, with values typed from the packet format
    function frame_record take_frame(input logic [WordWidth-1:0] header);
      frame_record frame;
      frame = tail.take(header);
      if (frame == null) fail($sformatf("no frame with header %h left the chain", header));
      return frame;
    endfunction

    function void expect_word(input frame_record frame, input int unsigned slot,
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

    function void expect_page(input frame_record frame, input logic [WordWidth-1:0] words[16],
                              input string what);
      for (int unsigned slot = 1; slot <= PageWords; slot++) begin
        expect_word(frame, slot, words[slot-1], $sformatf("%s word %0d", what, slot));
      end
    endfunction

    function void expect_unavailable_page(input frame_record frame,
                                          input logic [WordWidth-1:0] value, input string what);
      logic [WordWidth-1:0] words[16];
      words = '{default: value};
      expect_page(frame, words, what);
    endfunction

    function void expect_node_page(input frame_record frame, input logic [WordWidth-1:0] status,
                                   input logic [WordWidth-1:0] slice,
                                   input logic [WordWidth-1:0] chain,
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
    function logic [WordWidth-1:0] send_cfg(
        input enf_dest_mode_e mode, input int unsigned dest, input logic [WordWidth-1:0] slice,
        input logic [WordWidth-1:0] chain, input logic [WordWidth-1:0] capture,
        input bit trailer_ok, input int unsigned idle_percent);
      logic [WordWidth-1:0] header;
      word_queue_t payload;
      longint edges[$];
      header  = make_header(OP_CFG, mode, dest, 1'b1, CfgLength);
      payload = '{slice, chain, capture};
      queue_packet(header, payload, trailer_ok, idle_percent, edges);
      if (trailer_ok) begin
        for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
          if (mode == DEST_BROADCAST || (mode == DEST_UNICAST && NodeIds[slot] == dest) ||
              (mode == DEST_GROUP && intent[slot][2][16+dest])) begin
            intent[slot] = '{slice, chain, capture};
          end
        end
      end
      return header;
    endfunction

    function logic [WordWidth-1:0] send_page_request(
        input int unsigned dest, input int unsigned page, input bit clear, input bit trailer_ok,
        input int unsigned idle_percent);
      logic [WordWidth-1:0] header;
      longint edges[$];
      header = make_header(OP_STATUS, DEST_UNICAST, dest, 1'b1, StatusPageLength);
      queue_packet(header, status_payload(page, clear, StatusPageLength), trailer_ok, idle_percent,
                   edges);
      return header;
    endfunction

    function logic [WordWidth-1:0] send_summary(
        input enf_dest_mode_e mode, input int unsigned group, input int unsigned idle_percent,
        output word_queue_t payload, output longint edges[$]);
      logic [WordWidth-1:0] header;
      header  = make_header(OP_STATUS, mode, group, 1'b1, SummaryLength);
      payload = status_payload(0, 1'b0, SummaryLength);
      queue_packet(header, payload, 1'b1, idle_percent, edges);
      return header;
    endfunction

    function logic [WordWidth-1:0] status_of(input int unsigned id, input bit valid,
                                             input bit error, input bit lost);
      return {8'hA5, 13'd0, error, valid, 1'b0, lost, 1'b1, 6'(id)};
    endfunction

    function logic [WordWidth-1:0] unavailable_of(input int unsigned id, input bit lost);
      return {8'h5A, 16'd0, lost, 1'b0, 6'(id)};
    endfunction

    // directed scenarios
    logic [WordWidth-1:0] cfg_slice_17;
    logic [WordWidth-1:0] cfg_chain_17;
    logic [WordWidth-1:0] cfg_capture_17;
    logic [WordWidth-1:0] cfg_slice_42;
    logic [WordWidth-1:0] cfg_chain_42;
    logic [WordWidth-1:0] cfg_capture_42;

    task directed_basic();
      logic [WordWidth-1:0] header;
      frame_record frame;
      word_queue_t payload;
      longint edges[$];

      // broadcast summary with every node fresh
      header = send_summary(DEST_BROADCAST, 0, 20, payload, edges);
      drain();
      frame = take_frame(header);
      expect_word(frame, 0, payload[0], "summary page word");
      expect_word(frame, 1, 32'hA500_0040, "summary node 0");
      expect_word(frame, 2, payload[2], "summary word 2");
      expect_word(frame, 18, 32'hA500_0051, "summary node 17");
      expect_word(frame, 43, 32'hA500_006A, "summary node 42");
      expect_word(frame, 64, 32'hA500_007F, "summary node 63");

      // unicast configuration and page 0
      cfg_slice_17   = slice_word(0, 8, 8, 16, 0, SCAN_COMPARE);
      cfg_chain_17   = chain_word(1536, 64, 8);
      cfg_capture_17 = capture_word(4, 2, 3, 16'h0009);
      void'(send_cfg(DEST_UNICAST, 17, cfg_slice_17, cfg_chain_17, cfg_capture_17, 1'b1, 20));
      header = send_page_request(17, 0, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(header);
      expect_node_page(frame, 32'hA500_0251, 32'h0104_1100, 32'h0440_0600, 32'h0009_1A04,
                       "node 17 page 0");

      header = send_page_request(42, 0, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(header);
      expect_node_page(frame, 32'hA500_006A, '0, '0, '0, "node 42 page 0 before any CFG");

      header = send_page_request(17, 5, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(header);
      expect_unavailable_page(frame, '0, "node 17 page 5");
    endtask

    task directed_groups();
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
      frame = take_frame(header);
      expect_word(frame, 1, 32'hA500_0040, "group 1 node 0");
      expect_word(frame, 18, 32'hA500_0051, "group 1 node 17");
      expect_word(frame, 43, 32'hA500_026A, "group 1 node 42");
      expect_word(frame, 64, 32'hA500_007F, "group 1 node 63");

      header = send_summary(DEST_GROUP, 5, 20, payload, edges);
      drain();
      frame = take_frame(header);
      expect_word(frame, 1, payload[1], "group 5 non-member node 0");
      expect_word(frame, 18, payload[18], "group 5 non-member node 17");
      expect_word(frame, 43, 32'hA500_026A, "group 5 node 42");
      expect_word(frame, 64, payload[64], "group 5 non-member node 63");

      header = send_page_request(42, 0, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(header);
      expect_node_page(frame, 32'hA500_026A, cfg_slice_42, cfg_chain_42, cfg_capture_42,
                       "node 42 page 0 after group CFG");
    endtask

    task directed_refusals();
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
      frame = take_frame(header);
      expect_node_page(frame, 32'hA500_047F, slice, chain, capture, "refused CFG on node 63");

      header = send_summary(DEST_GROUP, 8, 20, payload, edges);
      drain();
      frame = take_frame(header);
      expect_word(frame, 64, 32'hA500_047F, "refused CFG membership applies");
      expect_word(frame, 1, payload[1], "node 0 outside group 8");

      // too few bits per shift for the chain count
      slice   = slice_word(0, 4, 0, 0, 0, SCAN_LOAD);
      chain   = chain_word(10, 9, 2);
      capture = capture_word(2, 1, 1, 16'h0000);
      void'(send_cfg(DEST_UNICAST, 0, slice, chain, capture, 1'b1, 20));
      header = send_page_request(0, 0, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(header);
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
      frame = take_frame(header);
      expect_node_page(frame, 32'hA500_0051, '0, '0, capture_word(0, 0, 0, 16'h0002),
                       "bad trailer CFG not applied");
    endtask

    // a CFG trailer and the next header on consecutive edges
    task directed_back_to_back();
      logic [WordWidth-1:0] header;
      frame_record frame;
      word_queue_t payload;
      longint edges[$];

      void'(send_cfg(DEST_UNICAST, 0, '0, '0, capture_word(0, 0, 0, 16'h0040), 1'b1, 0));
      header = send_summary(DEST_GROUP, 6, 0, payload, edges);
      void'(send_cfg(DEST_UNICAST, 0, '0, '0, capture_word(0, 0, 0, 16'h0000), 1'b1, 0));
      void'(send_summary(DEST_GROUP, 6, 0, payload, edges));
      drain();
      frame = take_frame(header);
      expect_word(frame, 1, 32'hA500_0040, "membership in force on the next edge");
      frame = take_frame(header);
      expect_word(frame, 1, payload[1], "membership removed on the next edge");
    endtask

    task directed_power();
      logic [WordWidth-1:0] header;
      frame_record frame;
      word_queue_t payload;
      longint edges[$];
      longint header_edge;

      // node 17 powers off while a stream passes
      void'(send_cfg(DEST_UNICAST, 17, cfg_slice_17, cfg_chain_17, cfg_capture_17, 1'b1, 0));
      queue_packet(make_header(OP_STREAM, DEST_BROADCAST, 0, 1'b1, 30), random_payload(30), 1'b1,
                   20, edges);
      schedule(edges[10], EVENT_POWER, 1, 1'b0);
      drain();

      // in one summary, node 42 drops so its word latches at e+2, node 63 so its word latches at e+1
      queue_idle(4);
      header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
      schedule(edges[44], EVENT_POWER, 2, 1'b0);
      schedule(edges[65] + 2, EVENT_POWER, 3, 1'b0);
      drain();
      frame = take_frame(header);
      expect_word(frame, 18, unavailable_of(17, 1'b1), "node 17 off");
      expect_word(frame, 43, unavailable_of(42, 1'b1), "node 42 word at the power drop");
      expect_word(frame, 64, status_of(63, 1'b0, 1'b1, 1'b0), "node 63 word before the drop");

      header = send_page_request(17, 0, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(header);
      expect_unavailable_page(frame, unavailable_of(17, 1'b1), "page request to node 17 off");

      // node 17 returns during a summary and waits for the next header
      queue_idle(4);
      header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
      schedule(edges[0] + 1, EVENT_POWER, 1, 1'b1);
      drain();
      frame = take_frame(header);
      expect_word(frame, 18, unavailable_of(17, 1'b1), "node 17 powered on mid-packet");

      // header at node 63 exactly five edges after power-on, at node 42 one edge after
      queue_idle(8);
      header_edge = next_edge();
      schedule(header_edge + 3 - 5, EVENT_POWER, 3, 1'b1);
      schedule(header_edge + 2 - 1, EVENT_POWER, 2, 1'b1);
      header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
      drain();
      frame = take_frame(header);
      expect_word(frame, 18, status_of(17, 1'b0, 1'b0, 1'b1), "node 17 after power-on");
      expect_word(frame, 43, unavailable_of(42, 1'b1), "node 42 header one edge after power-on");
      expect_word(frame, 64, status_of(63, 1'b0, 1'b0, 1'b1), "node 63 header five edges after");

      // clear_lost needs a good trailer
      header = send_page_request(17, 0, 1'b1, 1'b0, 20);
      drain();
      header = send_page_request(17, 0, 1'b1, 1'b1, 20);
      drain();
      frame = take_frame(header);
      expect_word(frame, 1, status_of(17, 1'b0, 1'b0, 1'b1), "clear with a bad trailer");
      frame = take_frame(header);
      expect_word(frame, 1, status_of(17, 1'b0, 1'b0, 1'b1), "frame of the clear shows the loss");
      void'(send_page_request(42, 0, 1'b1, 1'b1, 20));
      void'(send_page_request(63, 0, 1'b1, 1'b1, 20));
      header = send_summary(DEST_BROADCAST, 0, 20, payload, edges);
      drain();
      frame = take_frame(header);
      expect_word(frame, 18, status_of(17, 1'b0, 1'b0, 1'b0), "node 17 loss cleared");
      expect_word(frame, 43, status_of(42, 1'b0, 1'b0, 1'b0), "node 42 loss cleared");
    endtask

    task directed_enable();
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
      frame = take_frame(header);
      expect_word(frame, 43, unavailable_of(42, 1'b0), "disable seen the edge before");

      // disable seen at the edge that latches the word
      queue_idle(4);
      header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
      slot_edge = edges[44] + 2;
      schedule(slot_edge, EVENT_ENABLE, 2, 1'b0);
      drain();
      frame = take_frame(header);
      expect_word(frame, 43, status_of(42, 1'b1, 1'b0, 1'b0), "disable seen at the latching edge");

      // configuration while disabled is not applied, and re-enable mid-packet waits
      void'(send_cfg(DEST_UNICAST, 42, '0, '0, '0, 1'b1, 20));
      queue_idle(4);
      header_edge = next_edge();
      header = send_page_request(42, 0, 1'b0, 1'b1, 0);
      schedule(header_edge + 2, EVENT_ENABLE, 2, 1'b1);
      drain();
      frame = take_frame(header);
      expect_unavailable_page(frame, unavailable_of(42, 1'b0), "re-enabled mid-packet");

      header = send_page_request(42, 0, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(header);
      expect_node_page(frame, 32'hA500_026A, cfg_slice_42, cfg_chain_42, cfg_capture_42,
                       "configuration kept across disable");
      intent[2] = '{cfg_slice_42, cfg_chain_42, cfg_capture_42};
    endtask

    // return mode on node 42: a pattern, a capture that inverts the chains, and the next pattern
    task directed_return();
      logic [WordWidth-1:0] header;
      logic [WordWidth-1:0] expected;
      word_queue_t first;
      word_queue_t second;
      frame_record frame;
      longint edges[$];
      int unsigned lag;

      void'(send_cfg(
          DEST_UNICAST,
          42,
          slice_word(
              0, 4, 0, 0, 24, SCAN_RETURN
          ),
          chain_word(
              7, 8, 2
          ),
          capture_word(
              2, 1, 1, 16'h0000
          ),
          1'b1,
          0
      ));
      lag = 4;
      first = random_payload(2 + (7 + lag) * 2);
      first[0] = {4'd0, 1'b0, 1'b1, 1'b1, 1'b1, 12'd0, 12'd1};
      first[1] = 32'd0;
      queue_packet(make_header(OP_STREAM, DEST_UNICAST, 42, 1'b1, first.size()), first, 1'b1, 10,
                   edges);
      queue_packet(make_header(OP_CAPTURE, DEST_UNICAST, 42, 1'b0, 0), random_payload(0), 1'b1, 0,
                   edges);
      second = random_payload(2 + (7 + lag) * 2);
      second[0] = {4'd0, 1'b1, 1'b1, 1'b1, 1'b1, 12'd1, 12'd2};
      second[1] = 32'd0;
      header = make_header(OP_STREAM, DEST_UNICAST, 42, 1'b1, second.size());
      queue_packet(header, second, 1'b1, 10, edges);
      drain();

      // both patterns have the same header, so the second frame is taken
      frame = take_frame(header);
      frame = take_frame(header);

      // chain j at shift s unloads the inverted stimulus bit j of shift s of the first pattern
      for (int unsigned shift = 0; shift < 7; shift++) begin
        for (int unsigned position = 0; position < 2; position++) begin
          expected = second[2+(shift+lag)*2+position];
          expected[27:24] = ~first[2+shift*2+position][3:0];
          expect_word(frame, 2 + (shift + lag) * 2 + position, expected, $sformatf(
                      "returned shift %0d word %0d", shift, position));
        end
      end
      for (int unsigned index = 0; index < 2 + lag * 2; index++) begin
        expect_word(frame, index, second[index], "words before the returned data");
      end
      intent[2] = '{
          slice_word(0, 4, 0, 0, 24, SCAN_RETURN),
          chain_word(7, 8, 2),
          capture_word(2, 1, 1, 16'h0000)
      };
      intent_loaded[2] = 12'd2;
    endtask

    // scan packets against the one-cycle session of an MBIST packet that finds no memory on node 42
    function void send_session(input int unsigned gap);
      word_queue_t payload;
      longint edges[$];
      payload.push_back(32'h0000_0001);
      payload.push_back(32'h0000_0211);
      repeat (MbistLength - 2) payload.push_back('0);
      queue_packet(make_header(OP_MBIST, DEST_UNICAST, 42, 1'b0, MbistLength), payload, 1'b1, 0,
                   edges);
      queue_idle(gap);
    endfunction

    function void send_clear(input int unsigned node);
      word_queue_t payload;
      longint edges[$];
      payload.push_back(32'd3);
      queue_packet(make_header(OP_REPAIR, DEST_UNICAST, node, 1'b0, RepairLength), payload, 1'b1, 0,
                   edges);
    endfunction

    task directed_session();
      logic [WordWidth-1:0] header;
      logic [WordWidth-1:0] words[16];
      word_queue_t stream;
      frame_record frame;
      longint edges[$];

      // a stream header right behind the trailer is ignored and reported
      send_clear(42);
      send_session(0);
      stream = random_payload(2 + (7 + 4) * 2);
      stream[0] = {4'd0, 1'b1, 1'b1, 1'b1, 1'b1, 12'h456, 12'h123};
      stream[1] = 32'd0;
      header = make_header(OP_STREAM, DEST_UNICAST, 42, 1'b1, stream.size());
      queue_packet(header, stream, 1'b1, 0, edges);
      drain();
      frame = take_frame(header);
      foreach (stream[i]) expect_word(frame, i, stream[i], $sformatf("ignored stream word %0d", i));

      header = send_page_request(42, 1, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      words = '{default: '0};
      words[3] = 32'h0000_0002;
      words[4] = 32'h0456_0123;
      expect_page(frame, words, "invalid list after a stream in a session");
      header = send_page_request(42, 0, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      expect_word(frame, 1, 32'hA522_126A, "status after a stream in a session");
      expect_word(frame, 5, 32'h0000_0002, "held pattern kept after a stream in a session");

      // a capture right behind the trailer does not run
      send_clear(42);
      send_session(0);
      queue_packet(make_header(OP_CAPTURE, DEST_UNICAST, 42, 1'b0, CaptureLength), random_payload(0
                   ), 1'b1, 0, edges);
      header = send_page_request(42, 0, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      expect_word(frame, 1, 32'hA522_026A, "status after a capture in a session");
      expect_word(frame, 5, 32'h0000_0002, "no capture in a session");

      // one idle word later the session is over and the capture runs
      send_clear(42);
      send_session(1);
      queue_packet(make_header(OP_CAPTURE, DEST_UNICAST, 42, 1'b0, CaptureLength), random_payload(0
                   ), 1'b1, 0, edges);
      header = send_page_request(42, 0, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      expect_word(frame, 1, 32'hA502_026A, "status after a capture behind a session");
      expect_word(frame, 5, 32'h0000_1002, "capture after the session");
    endtask

    // node faults reduced to one packet or access each, run with +node_cases
    function void queue_cases(output logic [WordWidth-1:0] headers[3]);
      word_queue_t stream;
      word_queue_t payload;
      longint edges[$];

      // a CAPTURE with a bad trailer right behind the session is ignored because of the session
      send_clear(42);
      send_session(0);
      queue_packet(make_header(OP_CAPTURE, DEST_UNICAST, 42, 1'b0, CaptureLength), random_payload(0
                   ), 1'b0, 0, edges);
      headers[0] = send_page_request(42, 0, 1'b0, 1'b1, 0);

      // the same for a STREAM packet, which also lists its indices as invalid and passes
      send_clear(42);
      send_session(0);
      stream = random_payload(2 + 4);
      stream[0] = {4'd0, 1'b1, 1'b1, 1'b1, 1'b1, 12'h456, 12'h123};
      stream[1] = 32'd0;
      queue_packet(make_header(OP_STREAM, DEST_UNICAST, 42, 1'b0, stream.size()), stream, 1'b0, 0,
                   edges);
      headers[1] = send_page_request(42, 0, 1'b0, 1'b1, 0);

      // an APB clear of results reaches node 42 two edges before its word of a summary frame
      send_clear(42);
      stream[0] = {4'd0, 1'b1, 1'b1, 1'b1, 1'b1, 12'h456, 12'h123};
      stream[1] = 32'd3;
      queue_packet(make_header(OP_STREAM, DEST_UNICAST, 42, 1'b0, stream.size()), stream, 1'b1, 0,
                   edges);
      headers[2] = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
      repeat (edges[44] - 2 - (edge_count + 2) - ctrl_queue.size()) ctrl_queue.push_back('0);
      ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 42, 12, 32'd3));
    endfunction

    function void check_cases(input logic [WordWidth-1:0] headers[3]);
      frame_record frame;
      frame = take_frame(headers[0]);
      expect_word(frame, 1, 32'hA522_026A,
                  "status after a capture with a bad trailer in a session");
      frame = take_frame(headers[1]);
      expect_word(frame, 1, 32'hA522_126A, "status after a stream with a bad trailer in a session");
      frame = take_frame(headers[2]);
      expect_word(frame, 43, 32'hA500_026A, "summary word one cycle after an APB clear of results");
    endfunction

    // a STREAM right behind a CAPTURE holds its first shift and overruns with the second
    task directed_overrun();
      logic [WordWidth-1:0] header;
      word_queue_t stream;
      frame_record frame;
      longint edges[$];

      send_clear(17);
      void'(send_cfg(
          DEST_UNICAST,
          17,
          slice_word(
              0, 8, 0, 0, 0, SCAN_LOAD
          ),
          chain_word(
              4, 8, 1
          ),
          capture_word(
              8, 1, 1, 16'h0000
          ),
          1'b1,
          0
      ));
      stream = random_payload(2 + 4);
      stream[0] = {4'd0, 1'b0, 1'b1, 1'b1, 1'b1, 12'h000, 12'h0A1};
      stream[1] = 32'd0;
      queue_packet(make_header(OP_STREAM, DEST_UNICAST, 17, 1'b0, stream.size()), stream, 1'b1, 0,
                   edges);
      queue_packet(make_header(OP_CAPTURE, DEST_UNICAST, 17, 1'b0, CaptureLength), random_payload(0
                   ), 1'b1, 0, edges);
      capture_queue_edge = -1000;
      stream[0] = {4'd0, 1'b1, 1'b1, 1'b1, 1'b1, 12'h0A1, 12'h0B2};
      queue_packet(make_header(OP_STREAM, DEST_UNICAST, 17, 1'b0, stream.size()), stream, 1'b1, 0,
                   edges);
      header = send_page_request(17, 1, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      expect_word(frame, 4, 32'h0000_0002, "invalid count after an overrun");
      expect_word(frame, 5, 32'h00A1_00B2, "invalid list after an overrun");
      header = send_page_request(17, 0, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      expect_word(frame, 1, 32'hA500_5251, "status after an overrun");
      expect_word(frame, 5, 32'h0000_00A1, "held pattern after an overrun");
    endtask

    // a session of three memories on two lanes, each of 8 words under March C- with one background,
    // optionally stopped by a disable while the third memory is in test
    task directed_memories(input bit stop);
      localparam int unsigned Operations = 80;
      word_queue_t payload;
      frame_record frame;
      logic [WordWidth-1:0] header;
      logic [WordWidth-1:0] state;
      longint edges[$];
      longint trailer;
      longint start[3];
      longint last_done;
      longint seen;
      longint request_end;
      longint action_edge;
      logic [7:0] errors_before;
      bit active;
      logic [2:0] request;

      // command errors before the session
      header = send_page_request(NodeIds[MemorySlot], 4, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      state = frame == null || frame.payload.size() < 2 ? 'x : frame.payload[1];
      errors_before = state[23:16];

      payload.push_back(32'h0000_0070);
      payload.push_back(32'h0000_0212);
      repeat (MbistLength - 2) payload.push_back('0);
      queue_packet(make_header(OP_MBIST, DEST_UNICAST, NodeIds[MemorySlot], 1'b0, MbistLength),
                   payload, 1'b1, 0, edges);

      // delivered in the cycle before the hop register of the node holds it
      trailer = edges[edges.size()-1] + MemorySlot - 1;
      start[0] = trailer + 5;
      start[1] = trailer + 5;
      start[2] = start[0] + 9 + Operations;
      last_done = start[2] + 8 + Operations;
      seen = stop ? start[2] + 3 + 20 : last_done + 100;
      request_end = stop ? seen + 1 : last_done + 2;
      if (stop) begin
        schedule(seen, EVENT_ENABLE, MemorySlot, 1'b0);
        schedule(seen + 6, EVENT_ENABLE, MemorySlot, 1'b1);
      end

      // ACTION writes that reach the node in the last cycle of the session and in the cycle after
      // it. The first is refused with code 2 and the second, of code 0, is accepted.
      action_edge = last_done + 6 + 1 - MemorySlot;
      while (edge_count < last_done + 20) begin
        if (!stop && (edge_count + 2 == action_edge || edge_count + 2 == action_edge + 1)) begin
          if (ctrl_queue.size() != 0) fail("control ring busy before the ACTION writes");
          ctrl_queue.push_back(make_access(
                               CTRL_RING_WRITE,
                               NodeIds[MemorySlot],
                               12,
                               edge_count + 2 == action_edge ? 32'hF : 32'h0
                               ));
        end
        tick();
        request = edge_count >= trailer + 2 && edge_count < request_end ? 3'd2 : 3'd0;
        literal_checks++;
        if (node_sched_request[MemorySlot] !== request) begin
          fail($sformatf(
               "cycle %0d: request %0d, expected %0d",
               edge_count,
               node_sched_request[MemorySlot],
               request
               ));
        end
        for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
          active = memory >= 4 && memory < 7 && edge_count >= start[memory-4] + 3 &&
              edge_count < start[memory-4] + 3 + Operations && edge_count <= seen;
          if ((mem_req[MemorySlot][memory].rd_en | mem_req[MemorySlot][memory].wr_en) !== active)
          begin
            fail($sformatf(
                 "cycle %0d: memory %0d operation %b, expected %b",
                 edge_count,
                 memory,
                 mem_req[MemorySlot][memory].rd_en | mem_req[MemorySlot][memory].wr_en,
                 active
                 ));
          end
        end
      end

      header = send_page_request(NodeIds[MemorySlot], 4, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      state = frame == null || frame.payload.size() < 2 ? 'x : frame.payload[1];
      literal_checks++;
      if (state[12:0] !== (stop ? 13'h0E92 : 13'h0492) ||
          state[23:16] !== errors_before + 8'd1) begin
        fail($sformatf(
             "MBIST state after the session is %h, %0d command errors before", state, errors_before
             ));
      end
      expect_word(frame, 2, 32'h0000_0070, "memory select");
      expect_word(frame, 3, stop ? 32'h0000_0030 : 32'h0000_0070, "tested mask");
      expect_word(frame, 4, 32'h0000_0000, "failed mask");
    endtask

    // a disable that the engine first sees in the counting cycle of a session without memories
    task directed_session_stop(input int unsigned delay);
      logic [WordWidth-1:0] header;
      logic [WordWidth-1:0] status;
      word_queue_t payload;
      frame_record frame;
      longint edges[$];

      send_clear(42);
      payload.push_back(32'h0000_0001);
      payload.push_back(32'h0000_0211);
      repeat (MbistLength - 2) payload.push_back('0);
      queue_packet(make_header(OP_MBIST, DEST_UNICAST, 42, 1'b0, MbistLength), payload, 1'b1, 0,
                   edges);
      schedule(edges[edges.size()-1] + 2 + delay, EVENT_ENABLE, 2, 1'b0);
      schedule(edges[edges.size()-1] + 8, EVENT_ENABLE, 2, 1'b1);
      queue_idle(12);
      header = send_page_request(42, 4, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      literal_checks++;
      status = frame == null || frame.payload.size() < 2 ? 'x : frame.payload[1];
      if (status[7] !== 1'b1 || (delay == 0 && status[12:9] !== 4'd7)) begin
        fail($sformatf(
             "disable %0d edges after the MBIST trailer: page 4 word 1 is %h", delay, status));
      end
    endtask

    // a broadcast write to a partition register while node 0 is powered off
    task directed_broadcast_error();
      schedule(edge_count + 2, EVENT_POWER, 0, 1'b0);
      run(PowerWindow + 4);
      ctrl_queue.push_back(make_access(CTRL_RING_BCAST, 0, 8, 32'h0123_4567));
      ctrl_queue.push_back(make_access(CTRL_RING_BCAST, 0, 9, 32'h0000_0009));
      run(NodeTotal + 4);
      for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
        ctrl_queue.push_back(make_access(CTRL_RING_READ, NodeIds[slot], 8, '0));
        ctrl_queue.push_back(make_access(CTRL_RING_READ, NodeIds[slot], 9, '0));
      end
      drain();
      schedule(edge_count + 2, EVENT_POWER, 0, 1'b1);
      run(PowerWindow + 4);
    endtask

    // Partition accesses that reach a node in cycles e to e+4 after the edge e that first samples
    // its power-on, one a cycle. Cycles e+1 to e+3 may be answered either way, and the reference
    // takes a write as done exactly when its response has no error bit.
    task directed_power_on_window(input int unsigned rounds);
      int unsigned kind;
      int unsigned register;
      longint power_edge;
      longint reach;

      for (int unsigned round = 0; round < rounds; round++) begin
        for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
          schedule(edge_count + 2, EVENT_POWER, slot, 1'b0);
          run(PowerWindow + 4);
          for (int unsigned address = 8; address <= 10; address++) begin
            ctrl_queue.push_back(make_access(CTRL_RING_READ, NodeIds[slot], address, '0));
          end
          power_edge = edge_count + 12;
          schedule(power_edge, EVENT_POWER, slot, 1'b1);

          // the access of offset d is latched by the node at edge e+d+1
          reach = power_edge + 1 - slot;
          while (edge_count + 2 + ctrl_queue.size() < reach) ctrl_queue.push_back('0);
          for (int unsigned offset = 0; offset <= 4; offset++) begin
            kind = (round + slot + offset) % 4;
            register = 8 + (round + offset) % 3;
            unique case (kind)
              0, 1: begin
                ctrl_queue.push_back(make_access(CTRL_RING_WRITE, NodeIds[slot], register,
                                                 {8'(round), 8'(slot), 8'(offset), 8'($urandom())}));
              end
              2: begin
                ctrl_queue.push_back(make_access(CTRL_RING_READ, NodeIds[slot],
                                                 $urandom_range(0, 1) ? register : register + 9, '0));
              end
              default: begin
                ctrl_queue.push_back(make_access(CTRL_RING_WRITE, NodeIds[slot], 11, 32'd1));
              end
            endcase
          end

          // staged words and the configuration in force afterwards
          queue_idle(12);
          drain();
          for (int unsigned address = 8; address <= 10; address++) begin
            ctrl_queue.push_back(make_access(CTRL_RING_READ, NodeIds[slot], address, '0));
            ctrl_queue.push_back(make_access(CTRL_RING_READ, NodeIds[slot], address + 9, '0));
          end
          drain();
        end
      end
    endtask

    // a CFG_COMMIT of mode 0 that reaches node 17 in the cycle before the trailer of a CAPTURE
    // packet is in its hop register, so the header ran under the legal configuration
    task directed_commit_in_capture();
      longint edges[$];
      int unsigned pulses_before;

      void'(send_cfg(DEST_UNICAST, 17, slice_word(0, 8, 0, 0, 0, SCAN_LOAD), chain_word(4, 8, 1),
                     capture_word(2, 1, 1, 16'h0000), 1'b1, 0));
      for (int unsigned address = 8; address <= 10; address++) begin
        ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 17, address, '0));
      end
      drain();
      pulses_before = env_captures;

      queue_packet(make_header(OP_CAPTURE, DEST_UNICAST, 17, 1'b0, CaptureLength), random_payload(0
                   ), 1'b1, 0, edges);
      while (edge_count + 2 + ctrl_queue.size() < edges[1]) ctrl_queue.push_back('0);
      ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 17, 11, 32'd1));
      drain();
      run(CaptureGap);
      literal_checks++;
      if (env_captures != pulses_before + 1) begin
        fail($sformatf("capture under the header's configuration gave %0d pulses, expected 1",
                       env_captures - pulses_before));
      end
    endtask

    // the same commit one cycle before the first prefix word of a STREAM packet that loads one
    // pattern, so the packet shifts under the header's configuration and commits its pattern
    task directed_commit_in_stream();
      logic [WordWidth-1:0] header;
      word_queue_t payload;
      frame_record frame;
      longint edges[$];
      int unsigned shifts_before;

      void'(send_cfg(DEST_UNICAST, 17, slice_word(0, 8, 0, 0, 0, SCAN_LOAD), chain_word(4, 8, 1),
                     capture_word(2, 1, 1, 16'h0000), 1'b1, 0));
      for (int unsigned address = 8; address <= 10; address++) begin
        ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 17, address, '0));
      end
      drain();
      shifts_before = env_shifts;

      payload = random_payload(2 + 4);
      payload[0] = {4'd0, 1'b0, 1'b1, 1'b1, 1'b1, 12'd0, 12'd5};
      payload[1] = 32'd0;
      queue_packet(make_header(OP_STREAM, DEST_UNICAST, 17, 1'b0, payload.size()), payload, 1'b1,
                   0, edges);
      while (edge_count + 2 + ctrl_queue.size() < edges[1]) ctrl_queue.push_back('0);
      ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 17, 11, 32'd1));
      drain();
      run(CaptureGap);
      literal_checks++;
      if (env_shifts != shifts_before + 4) begin
        fail($sformatf("stream under the header's configuration gave %0d shifts, expected 4",
                       env_shifts - shifts_before));
      end

      // the good last segment made pattern 5 the held index, not yet valid without a capture
      header = send_page_request(17, 0, 1'b0, 1'b1, 0);
      drain();
      frame = take_frame(header);
      expect_word(frame, 5, 32'h0000_0005, "held pattern after the stream");
    endtask

    task reset_mid_traffic();
      logic [WordWidth-1:0] header;
      frame_record frame;
      longint edges[$];

      queue_packet(make_header(OP_STREAM, DEST_BROADCAST, 0, 1'b1, 40), random_payload(40), 1'b1,
                   10, edges);
      schedule(edges[20], EVENT_RESET, 0, 1'b0);
      run(40);
      schedule(edge_count + 2, EVENT_RESET, 0, 1'b1);
      queue_packet(make_header(OP_STREAM, DEST_BROADCAST, 0, 1'b1, 6), random_payload(6), 1'b1, 0,
                   edges);
      run(30);
      tail.frames.delete();

      // configuration is gone after reset
      header = send_page_request(17, 0, 1'b0, 1'b1, 20);
      drain();
      frame = take_frame(header);
      expect_node_page(frame, 32'hA500_0051, '0, '0, '0, "node 17 after core reset");
      foreach (intent[slot]) intent[slot] = '{default: '0};
    endtask

    // boundaries of the configuration rules, each read back through page 0 of node 0
    task directed_legality();
      legality_case_t cases[$];
      logic [WordWidth-1:0] header;
      frame_record frame;

      cases.push_back('{slice_word(31, 1, 0, 0, 0, SCAN_LOAD), chain_word(1, 64, 64),
                      capture_word(0, 4, 31, 0), 1, 0, "widest chain and last bit"});
      cases.push_back('{slice_word(24, 8, 16, 8, 0, SCAN_COMPARE), chain_word(9, 64, 8),
                      capture_word(9, 1, 1, 0), 1, 0, "touching compare fields"});
      cases.push_back('{slice_word(0, 8, 16, 4, 0, SCAN_COMPARE), chain_word(9, 8, 1),
                      capture_word(9, 1, 1, 0), 0, 1, "stimulus overlaps mask"});
      cases.push_back('{slice_word(8, 4, 0, 4, 0, SCAN_COMPARE), chain_word(9, 8, 2),
                      capture_word(9, 1, 1, 0), 1, 0, "mask between expected and stimulus"});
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
        void'(send_cfg(
            DEST_UNICAST, 0, cases[i].slice, cases[i].chain, cases[i].capture, 1'b1, 20
        ));
        header = send_page_request(0, 0, 1'b0, 1'b1, 20);
        drain();
        frame = take_frame(header);
        expect_node_page(frame, status_of(0, cases[i].valid, cases[i].error, 1'b0), cases[i].slice,
                         cases[i].chain, cases[i].capture, cases[i].what);
      end
    endtask

    // settle bits 7:4 and spacing bits 15:14 stay clear, so every capture ends inside the capture gap
    function int unsigned flip_bit();
      int unsigned position;
      do position = $urandom_range(0, 31); while (position inside {[4 : 7], 14, 15});
      return position;
    endfunction

    // random configurations keep their fields in bits 23:0 and return fields in 31:24, so no node
    // reads a field that another node returns into
    function void random_cfg(output logic [WordWidth-1:0] words[3]);
      int unsigned width = $urandom_range(1, 8);
      int unsigned mode = $urandom_range(1, 3);
      int unsigned chains = $urandom_range(1, width * 8 > 64 ? 64 : width * 8);
      int unsigned div = (chains + width - 1) / width + $urandom_range(0, 2);
      int unsigned blocks[3] = '{0, 8, 16};
      int unsigned offsets[3];
      int unsigned pick;
      blocks.shuffle();
      foreach (offsets[i]) offsets[i] = blocks[i] + $urandom_range(0, 8 - width);
      pick = $urandom_range(0, 99);
      if (pick < 10) mode = 0;
      words[0] = slice_word(offsets[0], width, offsets[1], offsets[2],
                            24 + $urandom_range(0, 8 - width), mode);
      words[1] = chain_word($urandom_range(1, 24), chains, div);
      words[2] = capture_word(
          $urandom_range(
              0, 15
          ),
          $urandom_range(
              1, 4
          ),
          $urandom_range(
              1, 7
          ),
          16'($urandom() & $urandom())
      );

      // refused variants
      if (pick >= 80 && pick < 88)
        words[0] = slice_word(
            offsets[0],
            width,
            offsets[1],
            offsets[0] + $urandom_range(
                0, width - 1
            ),
            0,
            SCAN_COMPARE
        );
      else if (pick >= 88 && pick < 94) words[$urandom_range(0, 2)] ^= 32'(1) << flip_bit();
      else if (pick >= 94) words[0][31:26] = 6'($urandom_range(1, 63));
    endfunction

    function int unsigned random_dest();
      return $urandom_range(0, 9) == 0 ? AbsentId : NodeIds[$urandom_range(0, NodeTotal-1)];
    endfunction

    function word_queue_t mbist_payload();
      word_queue_t payload;
      int unsigned elements = $urandom_range(1, 8);
      int unsigned fault = $urandom_range(0, 11);
      logic [WordWidth-1:0] element;
      payload.push_back($urandom());
      payload.push_back({
                        16'(0),
                        4'(elements),
                        3'($urandom_range(0, 2)),
                        1'($urandom()),
                        4'($urandom_range(1, 15)),
                        1'b0,
                        3'($urandom_range(1, 4))
                        });
      for (int unsigned i = 0; i < MarchElements; i++) begin
        element = '0;
        element[1:0] = 2'($urandom_range(0, 2));
        element[3:2] = 2'($urandom());
        for (int unsigned op = 0; op < 4; op++) element[4+3*op+:3] = 3'($urandom_range(0, 3));
        payload.push_back(element);
      end
      case (fault)
        0: payload[1][2:0] = $urandom_range(0, 1) ? 3'd0 : 3'($urandom_range(5, 7));
        1: payload[1][7:4] = '0;
        2: payload[1][3] = 1'b1;
        3: payload[1][11:9] = 3'($urandom_range(3, 7));
        4: payload[1][31:16] = 16'($urandom_range(1, 65535));
        5: payload[2+$urandom_range(0, elements-1)][1:0] = 2'd3;
        6: payload[2][6:4] = 3'($urandom_range(4, 7));
        7: payload[1][15:12] = $urandom_range(0, 1) ? 4'd0 : 4'($urandom_range(9, 15));
        8: payload[2+$urandom_range(0, 7)][31:16] = 16'($urandom_range(1, 65535));
        default: ;
      endcase
      return payload;
    endfunction

    // one pattern of one to three segments, shaped for the configuration meant for the reference node
    function void random_pattern(input enf_dest_mode_e mode, input int unsigned dest,
                                 input int unsigned reference);
      int unsigned length;
      int unsigned div;
      int unsigned lag;
      int unsigned total;
      int unsigned segments;
      int unsigned start;
      int unsigned count;
      int unsigned pick;
      logic [PatternIdWidth-1:0] load;
      logic [PatternIdWidth-1:0] unload;
      bit load_valid;
      bit unload_valid;
      bit first;
      bit last;
      bit trailer_ok;
      word_queue_t payload;
      longint edges[$];

      if (intent[reference][0][25:24] != 0 && cfg_legal(
              intent[reference][0], intent[reference][1], intent[reference][2]
          )) begin
        length = intent[reference][1][15:0];
        div = intent[reference][1][29:23];
      end else begin
        length = $urandom_range(1, 24);
        div = $urandom_range(1, 8);
      end
      lag = (8 + div - 1) / div;
      total = length + (intent[reference][0][25:24] == SCAN_RETURN ? lag : $urandom_range(0, 2));
      segments = total > 3 ? $urandom_range(1, 3) : 1;
      load = 12'(pattern_counter);
      pattern_counter++;
      unload = $urandom_range(0, 7) == 0 ? 12'($urandom()) : intent_loaded[reference];
      load_valid = $urandom_range(0, 9) != 0;
      unload_valid = $urandom_range(0, 4) != 0;
      pick = $urandom_range(0, 99);

      start = 0;
      for (int unsigned segment = 0; segment < segments; segment++) begin
        count = segment == segments - 1 ? total - start :
            $urandom_range(1, total - start - (segments - segment - 1));
        first = segment == 0;
        last = segment == segments - 1;
        trailer_ok = $urandom_range(0, 19) != 0;
        payload = random_payload(2 + count * div);
        payload[0] = {4'd0, unload_valid, load_valid, last, first, unload, load};
        payload[1] = {16'($urandom()) & 16'h0, 16'(start)};

        // sequence faults
        if (pick < 4 && first) payload[1][15:0] = 16'($urandom_range(1, 5));
        if (pick >= 4 && pick < 8 && !first) payload[1][15:0] = 16'(start + 1);
        if (pick >= 8 && pick < 11 && last && !first) break;
        if (pick >= 11 && pick < 14 && first && segments > 1) begin
          start += count;
          continue;
        end
        if (pick >= 14 && pick < 16 && last) payload = random_payload(2 + (count - 1) * div);
        if (pick >= 14 && pick < 16 && last) begin
          payload[0] = {4'd0, unload_valid, load_valid, last, first, unload, load};
          payload[1] = 32'(start);
        end

        queue_packet(make_header(OP_STREAM, mode, dest, $urandom_range(0, 1) == 1, payload.size()),
                     payload, trailer_ok, $urandom_range(0, 20), edges);

        // a memory test between two segments meets a pattern in progress
        if (!last && $urandom_range(0, 5) == 0) begin
          queue_packet(make_header(OP_MBIST, mode, dest, 1'b0, MbistLength), mbist_payload(), 1'b1,
                       0, edges);
        end
        start += count;
      end
      if ($urandom_range(0, 9) < 6) begin
        queue_packet(make_header(OP_CAPTURE, mode, dest, 1'b0, CaptureLength), random_payload(0),
                     $urandom_range(0, 19) != 0, 0, edges);
      end
      if (load_valid) begin
        for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
          if (mode == DEST_BROADCAST || (mode == DEST_UNICAST && NodeIds[slot] == dest) ||
              (mode == DEST_GROUP && intent[slot][2][16+dest])) begin
            intent_loaded[slot] = load;
          end
        end
      end
    endfunction

    function void random_packet();
      int unsigned choice = $urandom_range(0, 99);
      int unsigned idle_percent = $urandom_range(0, 30);
      bit trailer_ok = $urandom_range(0, 11) != 0;
      enf_dest_mode_e mode = enf_dest_mode_e'($urandom_range(0, 9) < 6 ? 0 : $urandom_range(1, 2));
      int unsigned dest = mode == DEST_UNICAST ? random_dest() : mode == DEST_GROUP ? $urandom_range(
          0, 15
      ) : 0;
      int unsigned reference;
      logic [WordWidth-1:0] cfg[3];
      longint edges[$];
      word_queue_t payload;

      // patterns often follow the last pattern's target, so that held patterns get unloaded
      if (choice >= 14 && choice < 40 && $urandom_range(0, 1) == 1) begin
        mode = last_pattern_mode;
        dest = last_pattern_dest;
      end
      last_pattern_mode = mode;
      last_pattern_dest = dest;

      reference = mode == DEST_UNICAST && slot_of(dest) < NodeTotal ? slot_of(dest) :
          $urandom_range(0, NodeTotal - 1);
      if (choice < 14) begin
        random_cfg(cfg);
        void'(send_cfg(mode, dest, cfg[0], cfg[1], cfg[2], trailer_ok, idle_percent));
      end else if (choice < 40) begin
        random_pattern(mode, dest, reference);
      end else if (choice < 46) begin
        queue_packet(make_header(OP_CAPTURE, mode, dest, $urandom_range(0, 1) == 1, CaptureLength),
                     random_payload(0), trailer_ok, idle_percent, edges);
      end else if (choice < 62) begin
        void'(send_page_request(
            random_dest(),
            $urandom_range(
                0, 15
            ),
            $urandom_range(
                0, 3
            ) == 0,
            trailer_ok,
            idle_percent
        ));
      end else if (choice < 72) begin
        payload = status_payload(0, 1'b0, SummaryLength);
        queue_packet(make_header(
                     OP_STATUS,
                     mode == DEST_UNICAST ? DEST_BROADCAST : mode,
                     mode == DEST_GROUP ? dest : 0,
                     1'b1,
                     SummaryLength
                     ), payload, trailer_ok, idle_percent, edges);
      end else if (choice < 75) begin
        queue_packet(make_header(OP_STATUS, DEST_CONTROLLER, 0, 1'b1, StatusPageLength),
                     status_payload(0, 1'b1, StatusPageLength), trailer_ok, idle_percent, edges);
      end else if (choice < 84) begin
        queue_packet(make_header(OP_MBIST, mode, dest, $urandom_range(0, 1) == 1, MbistLength),
                     mbist_payload(), trailer_ok, idle_percent, edges);
      end else if (choice < 95) begin
        payload.push_back(random_action());
        queue_packet(make_header(OP_REPAIR, mode, dest, $urandom_range(0, 1) == 1, RepairLength),
                     payload, trailer_ok, idle_percent, edges);
      end else begin
        queue_packet(make_header(OP_CTRL, DEST_CONTROLLER, 0, 1'b0, CtrlLength), random_payload(
                     CtrlLength), trailer_ok, idle_percent, edges);
      end
      if ($urandom_range(0, 3) == 0) queue_idle($urandom_range(1, 6));
    endfunction

    task random_traffic(input int unsigned packets, input int unsigned resets);
      int unsigned sent;
      int unsigned reset_points[$];

      repeat (resets) reset_points.push_back($urandom_range(1, packets - 1));
      defer_headers = 1'b1;
      short_captures = 1'b1;
      ctrl_traffic = 1'b1;
      sent = 0;
      while (sent < packets) begin
        if (drive_queue.size() < 4) begin
          random_packet();
          sent++;
          foreach (reset_points[i]) begin
            if (reset_points[i] == sent) begin
              schedule(edge_count + 2 + $urandom_range(0, 20), EVENT_RESET, 0, 1'b0);
              schedule(edge_count + 26 + $urandom_range(0, 3), EVENT_RESET, 0, 1'b1);
              capture_queue_edge = -1000;
              stream_queue_edge  = -100;
              foreach (intent[slot]) intent[slot] = '{default: '0};
            end
          end
        end

        // power and enable changes, power-on only away from headers in flight
        for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
          // a power-on keeps clear of headers and of partition broadcasts still on their way, which
          // would meet the node inside its power-on window
          if (!node_power_on[slot] && $urandom_range(
                  0, 59
              ) == 0 && edge_count + 2 > last_header_edge + 5 &&
              edge_count > last_partition_broadcast + NodeTotal + 4) begin
            schedule(edge_count + 2, EVENT_POWER, slot, 1'b1);
          end else if (node_power_on[slot] && $urandom_range(0, 899) == 0) begin
            schedule(edge_count + 2, EVENT_POWER, slot, 1'b0);
          end
          // nodes with memories are also stopped in their sessions
          if (models[slot].memories != null && models[slot].memories.open &&
              $urandom_range(0, 499) == 0) begin
            schedule(edge_count + 2, $urandom_range(0, 1) ? EVENT_ENABLE : EVENT_POWER, slot, 1'b0);
          end
          if (!regs_node_enable[slot] && $urandom_range(0, 39) == 0) begin
            schedule(edge_count + 2, EVENT_ENABLE, slot, 1'b1);
          end else if (regs_node_enable[slot] && $urandom_range(0, 699) == 0) begin
            schedule(edge_count + 2, EVENT_ENABLE, slot, 1'b0);
          end
        end
        tick();
      end

      // everything back on once the ring is quiet
      ctrl_traffic = 1'b0;
      drain();
      for (int unsigned slot = 0; slot < NodeTotal; slot++) begin
        if (!node_power_on[slot]) schedule(edge_count + 2, EVENT_POWER, slot, 1'b1);
        schedule(edge_count + 2, EVENT_ENABLE, slot, 1'b1);
      end
      run(12);
      defer_headers  = 1'b0;
      short_captures = 1'b0;
    endtask

    // control-ring accesses latched by node 0 at the given edges, in edge order, with idle cycles
    // between them; a later access on an edge already taken is dropped
    function void place_accesses(input timed_access_t list[$]);
      longint last_edge;
      list.sort(item) with (item.edge_number);
      last_edge = -1;
      foreach (list[i]) begin
        if (list[i].edge_number == last_edge) continue;
        if (edge_count + 2 + ctrl_queue.size() > list[i].edge_number) begin
          fail($sformatf("access for edge %0d placed too late", list[i].edge_number));
          continue;
        end
        while (edge_count + 2 + ctrl_queue.size() < list[i].edge_number) ctrl_queue.push_back('0);
        ctrl_queue.push_back(list[i].access);
        last_edge = list[i].edge_number;
      end
    endfunction

    // node 0 edge of an access that reaches the node of a slot in a cycle
    function longint access_edge(input int unsigned slot, input longint cycle);
      return cycle + 1 - slot;
    endfunction

    function timed_access_t timed(input longint edge_number, input enf_ctrl_ring_op_e op,
                                  input int unsigned slot, input int unsigned addr,
                                  input logic [WordWidth-1:0] data);
      timed_access_t item;
      item.edge_number = edge_number;
      item.access = make_access(op, NodeIds[slot], addr, data);
      return item;
    endfunction

    // reads of page 4 word 1 that reach the node in every cycle from first to last but the skipped
    function void page4_reads(input int unsigned slot, input longint first, input longint last,
                              input longint skipped[$], inout timed_access_t list[$]);
      for (longint cycle = first; cycle <= last; cycle++) begin
        if (cycle inside {skipped}) continue;
        list.push_back(timed(access_edge(slot, cycle), CTRL_RING_READ, slot, 16, 32'd4));
      end
    endfunction

    // The reads come back in order. Each read must show the count and last code of the errors
    // whose cycle is at or before its own, on top of what the first read showed.
    function void expect_error_steps(input int unsigned slot, input longint first,
                                     input longint last, input error_step_t steps[$],
                                     input longint skipped[$], input string what);
      enf_ctrl_word_t response;
      logic [7:0] base_count;
      logic [3:0] base_code;
      logic [7:0] count;
      logic [3:0] code;
      bit based;
      based = 1'b0;
      for (longint cycle = first; cycle <= last; cycle++) begin
        if (cycle inside {skipped}) continue;
        while (read_log.size() != 0 &&
               !(int'(read_log[0].node) == NodeIds[slot] && read_log[0].addr == 7'd16)) begin
          void'(read_log.pop_front());
        end
        if (read_log.size() == 0) begin
          fail($sformatf("%s: no read for cycle %0d", what, cycle));
          return;
        end
        response = read_log.pop_front();
        literal_checks++;
        if (!based) begin
          base_count = response.data[23:16];
          base_code = response.data[12:9];
          based = 1'b1;
        end
        count = base_count;
        code = base_code;
        foreach (steps[i]) begin
          if (steps[i].cycle > cycle) continue;
          count++;
          code = steps[i].code;
        end
        if (response.error !== 1'b0 || response.data[23:16] !== count ||
            response.data[12:9] !== code) begin
          fail($sformatf("%s: read in cycle %0d shows count %0d code %0d, expected %0d and %0d",
                         what, cycle, response.data[23:16], response.data[12:9], count, code));
        end
      end
    endfunction

    function error_step_t step_at(input longint cycle, input int unsigned code);
      error_step_t item;
      item.cycle = cycle;
      item.code = 4'(code);
      return item;
    endfunction

    function word_queue_t mbist_words(input logic [WordWidth-1:0] select,
                                      input logic [WordWidth-1:0] setup);
      word_queue_t payload;
      payload.push_back(select);
      payload.push_back(setup);
      repeat (MbistLength - 2) payload.push_back('0);
      return payload;
    endfunction

    // One command case at a node: an optional MBIST or REPAIR packet, an optional ACTION write
    // that reaches the node a given number of cycles after the packet's trailer is delivered, and
    // a read of page 4 word 1 in every cycle around them. Steps are given from the delivery cycle.
    task command_case(input int unsigned slot, input logic [3:0] opcode,
                      input word_queue_t payload, input bit with_write,
                      input int write_offset, input logic [WordWidth-1:0] write_data,
                      input int disable_offset, input int step_offsets[$],
                      input int step_codes[$], input string what);
      timed_access_t list[$];
      error_step_t steps[$];
      longint skipped[$];
      longint edges[$];
      longint delivered;
      longint write_edge;

      drain();
      read_log.delete();
      queue_idle(12);
      if (opcode == OP_MBIST || opcode == OP_REPAIR) begin
        queue_packet(make_header(enf_opcode_e'(opcode), DEST_UNICAST, NodeIds[slot], 1'b0,
                                 opcode == OP_MBIST ? MbistLength : RepairLength), payload, 1'b1,
                     0, edges);
        delivered = edges[edges.size()-1] + slot - 1;
      end else begin
        delivered = next_edge() + slot - 1;
      end
      if (disable_offset >= 0) begin
        schedule(delivered + 1 + disable_offset, EVENT_ENABLE, slot, 1'b0);
        schedule(delivered + 10, EVENT_ENABLE, slot, 1'b1);
      end
      if (with_write) begin
        write_edge = access_edge(slot, delivered + write_offset);
        list.push_back(timed(write_edge, CTRL_RING_WRITE, slot, 12, write_data));
        skipped.push_back(delivered + write_offset);
      end
      page4_reads(slot, delivered - 3, delivered + 6, skipped, list);
      place_accesses(list);
      foreach (step_offsets[i]) steps.push_back(step_at(delivered + step_offsets[i], step_codes[i]));
      drain();
      expect_error_steps(slot, delivered - 3, delivered + 6, steps, skipped, what);
    endtask

    // command errors in the cycles of section Node errors at node 42, which has no memories
    task directed_command_cycles();
      word_queue_t none;
      word_queue_t payload;
      collect_reads = 1'b1;

      // a refused MBIST packet shows in the cycle after its trailer is delivered
      command_case(2, OP_MBIST, mbist_words(32'h1, 32'h0000_0210), 1'b0, 0, '0, -1, '{1}, '{3},
                   "MBIST packet refused for its lane count");

      // a refused action shows two cycles after its request reaches the node
      command_case(2, '0, none, 1'b1, 0, 32'h0000_0010, -1, '{2}, '{6},
                   "ACTION write with a reserved bit");
      payload = '{32'h0000_0010};
      command_case(2, OP_REPAIR, payload, 1'b0, 0, '0, -1, '{2}, '{6},
                   "REPAIR trailer with a reserved bit");

      // an accepted action refuses the request of the next cycle with code 4
      payload = '{32'h0000_0000};
      command_case(2, OP_REPAIR, payload, 1'b1, 1, 32'h0000_0000, -1, '{3}, '{4},
                   "ACTION write in the cycle after an accepted REPAIR trailer");

      // a REPAIR trailer and an ACTION write in one cycle, the packet first
      payload = '{32'h0000_0010};
      command_case(2, OP_REPAIR, payload, 1'b1, 0, 32'h0000_0000, -1, '{2, 3}, '{6, 4},
                   "refused REPAIR trailer and ACTION write in one cycle");
      payload = '{32'h0000_0000};
      command_case(2, OP_REPAIR, payload, 1'b1, 0, 32'h0000_0001, -1, '{2}, '{4},
                   "accepted REPAIR trailer and ACTION write in one cycle");

      // an ACTION write in the cycle of an MBIST trailer with a good CRC is refused with code 2
      command_case(2, OP_MBIST, mbist_words(32'h1, 32'h0000_0210), 1'b1, 0, 32'h0000_0000, -1,
                   '{1, 2}, '{3, 2}, "refused MBIST trailer and ACTION write in one cycle");
      command_case(2, OP_MBIST, mbist_words(32'h1, 32'h0000_0211), 1'b1, 0, 32'h0000_0000, -1,
                   '{2}, '{2}, "accepted MBIST trailer and ACTION write in one cycle");

      // the stop of a session in its counting cycle meets the refusal of that write, and the
      // action's code is the last one
      command_case(2, OP_MBIST, mbist_words(32'h1, 32'h0000_0211), 1'b1, 0, 32'h0000_0000, 0,
                   '{2, 2}, '{7, 2}, "session stop and ACTION refusal in one cycle");
      command_case(2, OP_MBIST, mbist_words(32'h1, 32'h0000_0211), 1'b0, 0, '0, 0, '{2}, '{7},
                   "session stopped in its counting cycle");
      collect_reads = 1'b0;
    endtask

    // A CFG_COMMIT write that reaches node 42 in the cycle before a CFG trailer is in its hop
    // register (offset 0), or in the trailer's own cycle (offset 1), is discarded. Interrupt bit 4
    // then rises only when the packet is refused after a legal configuration.
    task commit_case(input bit before_legal, input bit staged_legal, input bit packet_legal,
                     input int unsigned offset);
      logic [WordWidth-1:0] legal_words[3];
      logic [WordWidth-1:0] staged_words[3];
      logic [WordWidth-1:0] refused_words[3];
      logic [WordWidth-1:0] packet_words[3];
      enf_ctrl_word_t response;
      timed_access_t list[$];
      longint edges[$];
      longint trailer_edge;
      bit rise;
      string what;

      legal_words = '{slice_word(0, 8, 8, 16, 0, SCAN_COMPARE), chain_word(10, 8, 1),
                      capture_word(2, 1, 1, 16'h0000)};
      refused_words = '{slice_word(0, 8, 8, 10, 0, SCAN_COMPARE), chain_word(10, 8, 1),
                        capture_word(2, 1, 1, 16'h0000)};
      staged_words = staged_legal ? '{slice_word(3, 4, 0, 0, 0, SCAN_LOAD), chain_word(5, 4, 1),
                                      capture_word(1, 2, 1, 16'h0000)} :
          '{slice_word(3, 9, 0, 0, 0, SCAN_LOAD), chain_word(5, 4, 1),
            capture_word(1, 2, 1, 16'h0000)};
      packet_words = packet_legal ? '{slice_word(8, 2, 0, 0, 24, SCAN_RETURN), chain_word(
          6, 4, 2), capture_word(3, 1, 2, 16'h0000)} : refused_words;
      what = $sformatf("commit %0d cycles before a CFG trailer, configurations %0d%0d%0d",
                       1 - offset, before_legal, staged_legal, packet_legal);

      drain();
      read_log.delete();
      if (before_legal) void'(send_cfg(DEST_UNICAST, 42, legal_words[0], legal_words[1],
                                       legal_words[2], 1'b1, 0));
      else void'(send_cfg(DEST_UNICAST, 42, refused_words[0], refused_words[1], refused_words[2],
                          1'b1, 0));
      drain();
      ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 42, 2, 32'h0000_0010));
      for (int unsigned address = 8; address <= 10; address++) begin
        ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 42, address, staged_words[address-8]));
      end
      drain();
      run(IrqSettle + 4);

      void'(send_cfg(DEST_UNICAST, 42, packet_words[0], packet_words[1], packet_words[2], 1'b1, 0));
      trailer_edge = next_edge() - 1;
      list.push_back(timed(trailer_edge + offset, CTRL_RING_WRITE, 2, 11, 32'd1));

      // status register and page 0 reads in the cycles around the trailer
      for (int d = -2; d <= 3; d++) begin
        if (d == offset) continue;
        list.push_back(timed(trailer_edge + d, CTRL_RING_READ, 2, d % 2 == 0 ? 1 : 17, 32'd0));
      end
      place_accesses(list);
      drain();
      run(IrqSettle + 4);

      // interrupt bit 4 and the configuration in force
      read_log.delete();
      ctrl_queue.push_back(make_access(CTRL_RING_READ, 42, 2, '0));
      ctrl_queue.push_back(make_access(CTRL_RING_READ, 42, 1, '0));
      drain();
      rise = before_legal && !packet_legal;
      literal_checks++;
      if (read_log.size() < 2) begin
        fail($sformatf("%s: reads missing", what));
        return;
      end
      response = read_log.pop_front();
      if (response.data[4] !== rise) begin
        fail($sformatf("%s: interrupt bit 4 is %b, expected %b", what, response.data[4], rise));
      end
      response = read_log.pop_front();
      if (response.data[10:9] !== {!packet_legal, packet_legal}) begin
        fail($sformatf("%s: status %h, expected the packet's configuration", what,
                       response.data));
      end
    endtask

    // A STATUS word in the hop register in the cycle after a commit write reached the node still
    // shows the configuration before the commit.
    task commit_under_status();
      logic [WordWidth-1:0] header;
      logic [WordWidth-1:0] legal_words[3];
      logic [WordWidth-1:0] staged_words[3];
      word_queue_t payload;
      frame_record frame;
      timed_access_t list[$];
      longint edges[$];

      legal_words = '{slice_word(0, 8, 8, 16, 0, SCAN_COMPARE), chain_word(10, 8, 1),
                      capture_word(2, 1, 1, 16'h0000)};
      staged_words = '{slice_word(3, 9, 0, 0, 0, SCAN_LOAD), chain_word(5, 4, 1),
                       capture_word(1, 2, 1, 16'h0000)};
      drain();
      void'(send_cfg(DEST_UNICAST, 42, legal_words[0], legal_words[1], legal_words[2], 1'b1, 0));
      for (int unsigned address = 8; address <= 10; address++) begin
        ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 42, address, staged_words[address-8]));
      end
      drain();

      // summary word of node 42 latched at the commit's edge, and a status read one cycle on
      header = send_summary(DEST_BROADCAST, 0, 0, payload, edges);
      list.push_back(timed(edges[44], CTRL_RING_WRITE, 2, 11, 32'd1));
      list.push_back(timed(edges[44] + 1, CTRL_RING_READ, 2, 1, 32'd0));
      place_accesses(list);
      drain();
      frame = take_frame(header);
      expect_word(frame, 43, 32'hA500_026A, "summary word at the edge of a refused commit");

      // page 0 with the commit at the edge of word 2, so words 1 and 2 show the configuration
      // before it and words 3 and 4 the staged one
      void'(send_cfg(DEST_UNICAST, 42, legal_words[0], legal_words[1], legal_words[2], 1'b1, 0));
      drain();
      header = make_header(OP_STATUS, DEST_UNICAST, 42, 1'b1, StatusPageLength);
      queue_packet(header, status_payload(0, 1'b0, StatusPageLength), 1'b1, 0, edges);
      list.delete();
      list.push_back(timed(edges[3], CTRL_RING_WRITE, 2, 11, 32'd1));
      place_accesses(list);
      drain();
      frame = take_frame(header);
      expect_word(frame, 1, 32'hA500_026A, "page 0 status word before a commit");
      expect_word(frame, 2, legal_words[0], "page 0 word 2 at the edge of a commit");
      expect_word(frame, 3, staged_words[1], "page 0 word 3 after a commit");
      expect_word(frame, 4, staged_words[2], "page 0 word 4 after a commit");
    endtask

    task directed_commit_cycles();
      collect_reads = 1'b1;
      ctrl_queue.push_back(make_access(CTRL_RING_WRITE, 42, 3, 32'h0000_0010));
      drain();
      commit_case(1'b1, 1'b0, 1'b1, 0);
      commit_case(1'b1, 1'b0, 1'b0, 0);
      commit_case(1'b0, 1'b1, 1'b0, 0);
      commit_case(1'b1, 1'b1, 1'b0, 0);
      commit_case(1'b0, 1'b0, 1'b1, 0);
      commit_case(1'b1, 1'b0, 1'b1, 1);
      commit_case(1'b1, 1'b0, 1'b0, 1);
      commit_under_status();
      collect_reads = 1'b0;
    endtask

    // Memories 0 to 3 of node 17 have 2 words and memories 4 and 5 have 4, each with a stuck-at-0
    // cell at row 0 and column 0, so under MATS+ each memory gives one record at the same
    // operation. Lanes that start or free in one cycle send their records in one cycle, and the
    // memory fail log takes them in lane order.
    task directed_lane_order();
      logic [WordWidth-1:0] header;
      logic [WordWidth-1:0] words[16];
      int unsigned expected[$];
      frame_record frame;
      timed_access_t list[$];
      longint edges[$];
      longint delivered;
      error_step_t steps[$];
      longint skipped[$];
      word_queue_t payload;

      // two lanes over four memories, then three lanes over five
      queue_packet(make_header(OP_MBIST, DEST_UNICAST, 17, 1'b0, MbistLength),
                   mbist_words(32'h0000_000F, 32'h0000_0412), 1'b1, 0, edges);
      drain();
      run(120);
      queue_packet(make_header(OP_MBIST, DEST_UNICAST, 17, 1'b0, MbistLength),
                   mbist_words(32'h0000_0037, 32'h0000_0413), 1'b1, 0, edges);

      // a REPAIR trailer and an ACTION write in one cycle of the session, both refused with code 2
      queue_idle(6);
      payload.push_back(32'd0);
      queue_packet(make_header(OP_REPAIR, DEST_UNICAST, 17, 1'b0, RepairLength), payload, 1'b1, 0,
                   edges);
      delivered = edges[edges.size()-1];
      collect_reads = 1'b1;
      read_log.delete();
      list.push_back(timed(access_edge(MemorySlot, delivered), CTRL_RING_WRITE, MemorySlot, 12,
                           32'd0));
      skipped.push_back(delivered);
      page4_reads(MemorySlot, delivered - 3, delivered + 6, skipped, list);
      place_accesses(list);
      drain();
      steps.push_back(step_at(delivered + 2, 2));
      steps.push_back(step_at(delivered + 3, 2));
      expect_error_steps(MemorySlot, delivered - 3, delivered + 6, steps, skipped,
                         "REPAIR trailer and ACTION write in one cycle of a session");
      collect_reads = 1'b0;
      run(150);

      expected = '{0, 1, 2, 3, 0, 1, 2, 4, 5};
      for (int unsigned page = 4; page <= 7; page++) begin
        header = send_page_request(17, page, 1'b0, 1'b1, 0);
        drain();
        frame = take_frame(header);
        if (page == 4) begin
          expect_word(frame, 3, 32'h0000_0037 | 32'h0000_000F, "tested mask");
          expect_word(frame, 4, 32'h0000_003F, "failed mask");
          expect_word(frame, 5, 32'(expected.size()), "memory fail log count");
        end
        if (page == 5 || page == 6) begin
          for (int unsigned entry = 0; entry < 8; entry++) begin
            int unsigned index = (page - 5) * 8 + entry;
            literal_checks++;
            if (frame == null || frame.payload.size() < 2 * entry + 2) continue;
            if (index >= expected.size()) begin
              if (frame.payload[2*entry+1] !== '0) fail($sformatf("log entry %0d not empty", index));
            end else if (frame.payload[2*entry+1][13:9] !== 5'(expected[index]) ||
                         frame.payload[2*entry+1][31] !== 1'b1) begin
              fail($sformatf("log entry %0d is %h, expected memory %0d", index,
                             frame.payload[2*entry+1], expected[index]));
            end
          end
        end
      end
    endtask
  endclass

  function automatic void memory_summary();
    int unsigned sessions = 0;
    int unsigned completed = 0;
    int unsigned disabled = 0;
    int unsigned powered_off = 0;
    int unsigned failed = 0;
    int unsigned repaired = 0;
    int unsigned unrepairable = 0;
    longint operations = 0;
    longint fields = 0;
    foreach (models[slot]) begin
      if (models[slot].memories == null) continue;
      sessions += models[slot].memories.sessions;
      completed += models[slot].memories.completed;
      disabled += models[slot].memories.disabled;
      powered_off += models[slot].memories.powered_off;
      failed += models[slot].memories.failed_memories;
      repaired += models[slot].memories.repaired_memories;
      unrepairable += models[slot].memories.unrepairable_memories;
      operations += models[slot].memories.checked_operations;
      fields += models[slot].memories.checked_fields;
    end
    $display(
        "memory sessions: %0d ran, %0d completed, %0d stopped by a disable, %0d lost to a power-off",
        sessions, completed, disabled, powered_off);
    $display(
        "memory tests: %0d failed, %0d repairable, %0d unrepairable, %0d operations compared, %0d repair accesses held back",
        failed, repaired, unrepairable, operations, held_repair_accesses);
    $display("%0d session fields compared outside a session", fields);
    $display("BIRA results that the exhaustive allocator could repair: %0d", memory_context.misses);
    if (sessions == 0 || completed == 0 || disabled == 0 || powered_off == 0 || failed == 0 ||
        fields < 100) begin
      fail("memory sessions below their minimum");
    end
  endfunction

  // small memories with faults in their cells and spares, so that sessions stay short
  function automatic void setup_memories(input int unsigned slot);
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      enf_mem_desc_t desc;
      int unsigned rows;
      int unsigned columns;
      if ($urandom_range(0, 4) != 0 && memory != 0) continue;
      desc = '0;
      desc.present = 1'b1;
      desc.two_port = 1'($urandom());
      desc.addr_bits = 4'($urandom_range(1, 3));
      desc.column_mux_log2 = 2'($urandom_range(0, desc.addr_bits < 2 ? desc.addr_bits : 2));
      desc.data_width_minus_one = 6'($urandom_range(0, 11));
      enf_dv_pkg::sram_setup.describe(slot, memory, desc);
      rows = 1 << (desc.addr_bits - desc.column_mux_log2);
      columns = (desc.data_width_minus_one + 1) << desc.column_mux_log2;
      repeat ($urandom_range(0, 4)) begin
        enf_dv_pkg::sram_setup.add_fault(
            slot, memory, enf_dv_pkg::enf_sram_fault_e'($urandom_range(0, 3)),
            $urandom_range(0, 9) == 0 ? rows + $urandom_range(0, SpareRows - 1) :
                $urandom_range(0, rows - 1),
            $urandom_range(0, 9) == 0 ? columns + $urandom_range(0, SpareColumns - 1) :
                $urandom_range(0, columns - 1));
      end
    end
  endfunction

  initial begin
    int unsigned packets;
    int unsigned trace_node;
    bit models_trace;
    logic [WordWidth-1:0] case_headers[3];
    node_bench bench;

    if (!$value$plusargs("packets=%d", packets)) packets = 3000;
    if ($value$plusargs("trace_node=%d", trace_node)) models_trace = 1'b1;
    void'($value$plusargs("report_limit=%d", report_limit));

    foreach (models[slot]) begin
      models[slot] = new(NodeIds[slot], ChainLengths[slot]);
      models[slot].trace = models_trace && NodeIds[slot] == trace_node;
      expected_word[slot] = '0;
      expected_care[slot] = '1;
      expected_ctrl[slot] = '0;
      ctrl_data_care[slot] = 1'b1;
      ctrl_error_care[slot] = 1'b1;
      node_power_on[slot] = 1'b1;
      regs_node_enable[slot] = 1'b1;
      deferred_valid[slot] = 1'b0;
      commit_taken[slot] = 1'b0;
      power_on_edge[slot] = -100;
      intent[slot] = '{default: '0};
      intent_loaded[slot] = '0;
      env_pulse[slot] = 1'b0;
      env_shift[slot] = 1'b0;
      env_si[slot] = '0;
      foreach (env_chain[slot][chain]) env_chain[slot][chain] = $urandom();
    end
    scan_so = '0;
    if ($test$plusargs("node_memories")) begin
      for (int unsigned memory = 4; memory < 7; memory++) begin
        enf_dv_pkg::sram_setup.describe(MemorySlot, memory,
                                        '{
                                            present: 1'b1,
                                            two_port: memory == 5,
                                            addr_bits: 4'd3,
                                            column_mux_log2: 2'(memory - 4),
                                            data_width_minus_one: 6'd3
                                        });
      end
      models[MemorySlot].mbist_unmodeled = 1'b1;
    end
    if ($test$plusargs("lane_order")) begin
      memory_context = new(NodeTotal);
      for (int unsigned memory = 0; memory < 6; memory++) begin
        enf_dv_pkg::sram_setup.describe(MemorySlot, memory,
                                        '{
                                            present: 1'b1,
                                            two_port: 1'b0,
                                            addr_bits: memory < 4 ? 4'd1 : 4'd2,
                                            column_mux_log2: 2'd0,
                                            data_width_minus_one: 6'd0
                                        });
        enf_dv_pkg::sram_setup.add_fault(MemorySlot, memory, enf_dv_pkg::SRAM_STUCK0, 0, 0);
      end
      models[MemorySlot].memories = new(MemorySlot, NodeIds[MemorySlot], memory_context);
    end
    if ($test$plusargs("random_memories")) begin
      memory_context = new(NodeTotal);
      foreach (RandomMemorySlots[i]) begin
        setup_memories(RandomMemorySlots[i]);
        models[RandomMemorySlots[i]].memories = new(RandomMemorySlots[i],
                                                    NodeIds[RandomMemorySlots[i]], memory_context);
      end
    end
    ring_word[0] = '0;
    ctrl_word[0] = '0;

    // a real falling edge, so every flop resets before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    edge_count = 0;
    release_edge = 1000000;
    last_header_edge = -100;
    last_header = '0;
    cfg_trailer_edge = -100;
    cfg_trailer_offset = 3;
    last_command_edge = -100;
    last_mbist_edge = -100;
    last_stream_edge = -100;
    last_effect_edge = -100;
    last_partition_broadcast = -100;
    stream_queue_edge = -100;
    capture_queue_edge = -1000;
    pattern_counter = 1;
    defer_headers = 1'b0;
    short_captures = 1'b0;
    stream_open = 1'b0;
    scan_packet_open = 1'b0;
    ctrl_traffic = 1'b0;
    tail = new();
    bench = new();
    bench.run(3);
    bench.schedule(edge_count + 2, EVENT_RESET, 0, 1'b1);
    bench.run(FirstWordEdge + 2);

    if ($test$plusargs("commit_in_capture")) begin
      bench.directed_commit_in_capture();
      errors += enf_tb_pkg::checks_failed;
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    if ($test$plusargs("commit_in_stream")) begin
      bench.directed_commit_in_stream();
      errors += enf_tb_pkg::checks_failed;
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    // command errors, REPAIR and ACTION requests of one cycle, and commits beside CFG trailers
    if ($test$plusargs("command_cycles")) begin
      bench.directed_commit_cycles();
      bench.directed_command_cycles();
      errors += enf_tb_pkg::checks_failed;
      $display(
          "command cycles: %0d literal checks, %0d refusals recorded behind a refused REPAIR trailer, %0d commits discarded for a trailer one cycle later, %0d lost to a trailer of their cycle",
          literal_checks, refusals_deferred, commits_under_trailer, commits_lost_to_trailer);
      if (literal_checks < 100 || refusals_deferred < 1 || commits_under_trailer < 5 ||
          commits_lost_to_trailer < 2) begin
        fail("command cycle cases checked too little");
      end
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    // lanes that start and free in one cycle
    if ($test$plusargs("lane_order")) begin
      bench.directed_lane_order();
      errors += enf_tb_pkg::checks_failed;
      $display("lane order: %0d literal checks, %0d operations compared, %0d sessions completed",
               literal_checks, models[MemorySlot].memories.checked_operations,
               models[MemorySlot].memories.completed);
      if (literal_checks < 20 || models[MemorySlot].memories.completed != 2) begin
        fail("lane order case checked too little");
      end
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    // partition accesses in the cycles after power-on
    if ($test$plusargs("power_on_window")) begin
      bench.directed_power_on_window(6);
      errors += enf_tb_pkg::checks_failed;
      $display(
          "partition accesses at power-on: %0d, %0d, %0d in cycles e+1, e+2, e+3, answered without error %0d, %0d, %0d",
          window_accesses[0], window_accesses[1], window_accesses[2], window_answers[0],
          window_answers[1], window_answers[2]);
      $display("control ring: %0d reads, %0d writes, %0d errors, %0d commits (%0d staged)",
               ctrl_reads, ctrl_writes, ctrl_errors, cfg_commits, stage_commits);
      foreach (window_accesses[cycle]) begin
        if (window_accesses[cycle] < 20) begin
          fail($sformatf("only %0d accesses in cycle e+%0d", window_accesses[cycle], cycle + 1));
        end
      end
      if (ctrl_errors < 20 || ctrl_reads < 100) fail("power-on window case checked too little");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    // memories on one node, with results typed from the specification
    if ($test$plusargs("node_memories")) begin
      bench.directed_memories(1'b1);
      bench.send_clear(NodeIds[MemorySlot]);
      bench.drain();
      bench.directed_memories(1'b0);
      errors += enf_tb_pkg::checks_failed;
      $display("memory case: %0d literal checks", literal_checks);
      if (literal_checks < 400) fail("memory case checked too little");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    bench.directed_basic();
    bench.directed_groups();
    bench.directed_refusals();
    bench.directed_back_to_back();
    bench.directed_legality();
    bench.directed_power();
    bench.directed_enable();
    bench.directed_return();
    bench.directed_session();
    if ($test$plusargs("node_cases")) begin
      bench.queue_cases(case_headers);
      bench.drain();
      bench.check_cases(case_headers);
      bench.directed_overrun();
      bench.directed_session_stop(1);
      bench.directed_session_stop(0);
    end
    if ($test$plusargs("broadcast_error")) bench.directed_broadcast_error();
    bench.reset_mid_traffic();
    bench.random_traffic(packets, 6);

    $display("compared %0d words, %0d literal checks, %0d commits (%0d refused, %0d staged)",
             compared_words, literal_checks, cfg_commits, cfg_refusals, stage_commits);
    $display("fills: %0d summary, %0d unavailable, %0d masked words", status_fills,
             unavailable_fills, masked_words);
    $display("page fills: %p", page_fills);
    $display(
        "scan: %0d patterns committed, %0d failed, %0d observed, %0d fail entries, %0d captures, %0d return words, %0d shifts and %0d capture pulses at the chains",
        patterns_committed, patterns_failed, patterns_observed, fail_entries, captures,
        return_words, env_shifts, env_captures);
    $display(
        "commands: %0d MBIST accepted, %0d refused, %0d stopped, %0d actions accepted, %0d refused (%0d recorded behind a refused REPAIR trailer), %0d scan packets ignored in a session",
        mbist_accepts, mbist_refusals, mbist_stops, actions_accepted, actions_refused,
        refusals_deferred, ignored_packets);
    $display(
        "control ring: %0d reads, %0d writes, %0d broadcasts, %0d merges, %0d errors, %0d unanswered, %0d first accesses, %0d partition accesses at power-on (%0d answered)",
        ctrl_reads, ctrl_writes, ctrl_broadcasts, ctrl_merges, ctrl_errors, ctrl_unanswered,
        ctrl_first_accesses, ctrl_partition_answers, ctrl_partition_taken);
    $display(
        "%0d power drops, %0d loss clears, %0d deferred headers, %0d resets, %0d interrupt checks",
        power_drops, lost_clears, deferred_headers, reset_count, irq_checks);
    $display(
        "%0d partition broadcasts reaching a powered-off node, %0d headers passing a node in its power-on window",
        broadcasts_at_off, window_headers);
    $display("capture windows: %0d shifts held, %0d overruns", held_shifts, overruns);
    $display(
        "CFG_COMMIT: %0d aimed writes, %0d meeting a header of their edge, %0d lost to a CFG trailer of their cycle, %0d discarded for a CFG trailer one cycle later",
        aimed_commits, commits_at_header, commits_lost_to_trailer, commits_under_trailer);

    if (cfg_commits < 40 || cfg_refusals < 5 || status_fills < 100 || unavailable_fills < 50 ||
        power_drops < 8 || lost_clears < 3 || reset_count < 4 || literal_checks < 150 ||
        return_words < 50 || patterns_committed < 20 || patterns_observed < 5 || fail_entries < 5 ||
        mbist_accepts < 5 || mbist_refusals < 5 || actions_accepted < 5 || actions_refused < 3 ||
        ctrl_reads < 200 || ctrl_writes < 100 || ctrl_merges < 50 || ctrl_errors < 20 ||
        stage_commits < 5 || irq_checks < 1000 || ignored_packets < 2 || commits_at_header < 1 ||
        commits_lost_to_trailer < 1 || broadcasts_at_off < 1 || window_headers < 1) begin
      fail("scenario counts below their minimum");
    end
    for (int unsigned page = 0; page < PageWords; page++) begin
      if (page_fills[page] < 3)
        fail($sformatf("page %0d filled only %0d times", page, page_fills[page]));
    end
    if (unspecified_hits != 0) fail("test stepped into the power-on window");
    if (memory_context != null) memory_summary();
    errors += enf_tb_pkg::checks_failed;

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

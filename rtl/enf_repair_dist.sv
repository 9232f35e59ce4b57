module enf_repair_dist
  import enf_pkg::*;
  import enf_fuse_pkg::*;
#(
    parameter int unsigned NODE_COUNT  = 64,
    parameter bit          ENABLE_BIRA = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // commands from the queue
    input  logic                    queue_dist_start,
    input  logic [CommandWidth-1:0] queue_dist_command,
    output logic                    dist_queue_done,

    // control ring
    output enf_ctrl_req_t  fuse_ctrl_req,
    input  enf_ctrl_resp_t ctrl_fuse_resp,

    // efuse controller
    output logic                     dist_fuse_read_valid,
    output logic [FuseAddrWidth-1:0] dist_fuse_read_addr,
    input  logic                     fuse_dist_read_ready,
    input  logic                     fuse_dist_data_valid,
    input  logic [    WordWidth-1:0] fuse_dist_data,
    output logic                     dist_fuse_program_valid,
    output logic [FuseAddrWidth-1:0] dist_fuse_program_addr,
    output logic [ FuseBitWidth-1:0] dist_fuse_program_bit,
    input  logic                     fuse_dist_program_ready,
    input  logic                     fuse_dist_program_done,

    // status
    output logic [FuseEndWidth-1:0]                dist_status_end,
    output logic                                   dist_status_load_done,
    output logic                                   dist_status_load_error,
    output logic                                   dist_status_header_error,
    output logic                                   dist_status_busy,
    output logic                                   dist_status_burn_done,
    output logic                                   dist_status_burn_error,
    output logic                                   dist_status_no_space,
    output logic                                   dist_status_node_error,
    output logic [CommandWidth-1:0]                dist_status_command,
    output logic [CounterWidth-1:0]                dist_regs_load_cycles,
    output logic [             2:0][WordWidth-1:0] dist_regs_analyze,
    output logic                                   dist_regs_done,
    output logic                                   dist_regs_error
);

  localparam logic [CounterWidth-1:0] LoadCyclesMax = '1;
  localparam logic [FuseEndWidth+4:0] ArrayWords = (FuseEndWidth + 5)'(FuseWords);
  localparam logic [8:0] BlockWordsMax = '1;

  enf_dist_state_e                                       state_q;
  enf_dist_state_e                                       state_d;
  logic                                                  boot_q;
  logic            [    CommandWidth-1:0]                command_q;
  logic                                                  command_enable;
  logic                                                  start_fire;
  logic                                                  finish;

  // control ring
  enf_ctrl_req_t                                         ring_req_q;
  enf_ctrl_req_t                                         ring_req_d;
  enf_ctrl_req_t                                         own_req;
  enf_ctrl_req_t                                         parse_ring_req;
  enf_ctrl_req_t                                         analyze_ring_req;
  logic                                                  ring_ready;
  logic                                                  own_fire;
  logic            [OutstandingWidth-1:0]                outstanding_q;
  logic                                                  outstanding_enable;
  logic                                                  ring_quiet;

  // units
  logic                                                  walk_start;
  logic            [   FuseAddrWidth-1:0]                walk_base;
  logic                                                  walk_single;
  logic                                                  walk_busy;
  logic                                                  walk_end_valid;
  logic            [    FuseEndWidth-1:0]                walk_end;
  logic                                                  walk_header_error;
  logic                                                  walk_read_valid;
  logic            [   FuseAddrWidth-1:0]                walk_read_addr;
  logic                                                  parse_block_start;
  logic            [   FuseAddrWidth-1:0]                parse_block_length;
  logic                                                  parse_word_valid;
  logic            [       WordWidth-1:0]                parse_word;
  logic                                                  parse_active;
  logic                                                  parse_room_idle;
  logic                                                  parse_room_busy;
  logic                                                  parse_stopped;
  logic                                                  parse_clear;
  logic                                                  parse_remove_q;
  logic                                                  parse_idle;
  logic                                                  parse_ring_ready;
  logic                                                  analyze_start;
  logic                                                  analyze_done;
  logic                                                  analyze_ring_ready;
  logic            [   MemCountWidth-1:0]                analyze_repair_count;
  logic            [   MemCountWidth-1:0]                analyze_unrepairable_count;
  logic            [  SkipCountWidth-1:0]                analyze_skipped_count;
  logic            [ RecordBitsWidth-1:0]                analyze_record_bits;
  logic            [RecordWordsWidth-1:0]                analyze_record_words;
  logic                                                  burn_start;
  logic                                                  burn_done;
  logic                                                  burn_error;
  logic                                                  burn_ram_read_en;
  logic            [   FuseAddrWidth-1:0]                burn_ram_read_addr;
  logic            [       WordWidth-1:0]                burn_ram_read_data;
  logic                                                  burn_read_valid;
  logic            [   FuseAddrWidth-1:0]                burn_read_addr;
  logic                                                  burn_phase;
  logic            [    FuseEndWidth+4:0]                burn_block_end;
  logic                                                  burn_fits;
  logic                                                  burn_nothing;

  // status
  logic            [    FuseEndWidth-1:0]                end_q;
  logic                                                  load_done_q;
  logic                                                  load_error_q;
  logic                                                  header_error_q;
  logic                                                  burn_done_q;
  logic                                                  burn_error_q;
  logic                                                  no_space_q;
  logic                                                  node_error_q;
  logic                                                  refused_q;
  logic                                                  bira_missing;
  logic            [    CounterWidth-1:0]                load_count_q;
  logic            [    CounterWidth-1:0]                load_cycles_q;
  logic                                                  load_phase;
  logic                                                  load_complete;
  logic                                                  merge_complete;
  logic            [                 2:0][WordWidth-1:0] analyze_q;
  logic            [                 8:0]                block_words;
  logic            [    FuseEndWidth-1:0]                free_words;
  logic                                                  done_q;
  logic                                                  error_q;
  logic                                                  error_now;

  assign start_fire = state_q == DIST_IDLE && queue_dist_start;
  assign bira_missing = !ENABLE_BIRA && (queue_dist_command == CTRL_REPAIR_ANALYZE ||
      queue_dist_command == CTRL_REPAIR_BURN || queue_dist_command == CTRL_LOAD_BIRA);

  // ring traffic, at most one access every other cycle
  assign ring_ready = !ring_req_q.valid;
  assign ring_quiet = outstanding_q == '0 && !ring_req_q.valid;

  always_comb begin
    own_req = '0;
    own_req.op = CTRL_RING_BCAST;
    if (state_q == DIST_LOAD_CLEAR && !boot_q) begin
      own_req.valid = 1'b1;
      own_req.addr  = NodeRegRepairClear;
      own_req.data  = WordWidth'(1);
    end else if (state_q == DIST_SOFT) begin
      own_req.valid = 1'b1;
      own_req.addr  = NodeRegAction;
      own_req.data  = WordWidth'(REPAIR_SOFT);
    end
  end

  always_comb begin
    ring_req_d = '0;
    if (ring_ready) begin
      if (own_req.valid) begin
        ring_req_d = own_req;
      end else if (state_q == DIST_ANALYZE) begin
        ring_req_d = analyze_ring_req;
      end else if (state_q == DIST_LOAD_WALK || state_q == DIST_BURN_MERGE) begin
        ring_req_d = parse_ring_req;
      end
    end
  end

  assign own_fire = own_req.valid && ring_ready;
  assign parse_ring_ready = ring_ready && !own_req.valid &&
      (state_q == DIST_LOAD_WALK || state_q == DIST_BURN_MERGE);
  assign analyze_ring_ready = ring_ready && !own_req.valid && state_q == DIST_ANALYZE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_req_q <= '0;
    end else if (ring_req_q.valid || ring_req_d.valid) begin
      ring_req_q <= ring_req_d;
    end
  end

  assign fuse_ctrl_req = ring_req_q;

  assign outstanding_enable = ring_req_q.valid != ctrl_fuse_resp.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (outstanding_enable) begin
      outstanding_q <= ring_req_q.valid ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // command sequence
  assign load_complete = !walk_busy && parse_idle && ring_quiet;
  assign merge_complete = load_complete;
  assign burn_block_end = (FuseEndWidth + 5)'(end_q) + (FuseEndWidth + 5)'(analyze_record_words) +
      1'b1;
  assign burn_fits = burn_block_end <= ArrayWords;
  assign burn_nothing = analyze_record_bits == '0;

  always_comb begin
    state_d = state_q;
    walk_start = 1'b0;
    walk_base = '0;
    walk_single = 1'b0;
    parse_clear = 1'b0;
    analyze_start = 1'b0;
    burn_start = 1'b0;
    finish = 1'b0;
    unique case (state_q)
      DIST_IDLE: begin
        if (queue_dist_start) begin
          if (bira_missing) begin
            state_d = DIST_FINISH;
          end else begin
            unique case (queue_dist_command)
              CTRL_REPAIR_ANALYZE, CTRL_REPAIR_BURN: begin
                analyze_start = 1'b1;
                state_d = DIST_ANALYZE;
              end
              CTRL_LOAD_FUSE: state_d = DIST_LOAD_CLEAR;
              CTRL_LOAD_BIRA: state_d = DIST_SOFT;
              default: state_d = DIST_FINISH;
            endcase
          end
        end
      end
      DIST_LOAD_CLEAR: begin
        if (boot_q || own_fire) begin
          walk_start  = 1'b1;
          parse_clear = 1'b1;
          state_d     = DIST_LOAD_WALK;
        end
      end
      DIST_LOAD_WALK: begin
        if (load_complete) begin
          state_d = DIST_FINISH;
        end
      end
      DIST_ANALYZE: begin
        if (analyze_done) begin
          state_d = (command_q == CTRL_REPAIR_BURN) ? DIST_BURN_CHECK : DIST_FINISH;
        end
      end
      DIST_BURN_CHECK: begin
        if (header_error_q || burn_nothing || !burn_fits) begin
          state_d = DIST_FINISH;
        end else begin
          burn_start = 1'b1;
          state_d = DIST_BURN_PROGRAM;
        end
      end
      // a failed block is walked as well, because only its header shows where the next
      // burn may start.
      DIST_BURN_PROGRAM: begin
        if (burn_done) begin
          walk_start = 1'b1;
          walk_base = end_q[FuseAddrWidth-1:0];
          walk_single = 1'b1;
          parse_clear = 1'b1;
          state_d = DIST_BURN_MERGE;
        end
      end
      DIST_BURN_MERGE: begin
        if (merge_complete) begin
          state_d = DIST_FINISH;
        end
      end
      DIST_SOFT: begin
        if (own_fire) begin
          state_d = DIST_DRAIN;
        end
      end
      DIST_DRAIN: begin
        if (ring_quiet) begin
          state_d = DIST_FINISH;
        end
      end
      DIST_FINISH: begin
        finish  = 1'b1;
        state_d = DIST_IDLE;
      end
      default: state_d = DIST_IDLE;
    endcase
  end

  // the load after reset starts in the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DIST_LOAD_CLEAR;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_q <= 1'b1;
    end else if (finish) begin
      boot_q <= 1'b0;
    end
  end

  assign command_enable = start_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q <= CTRL_LOAD_FUSE;
    end else if (command_enable) begin
      command_q <= queue_dist_command;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_remove_q <= 1'b0;
    end else if (walk_start) begin
      parse_remove_q <= walk_single;
    end
  end

  // fuse access owner
  assign burn_phase = state_q == DIST_BURN_PROGRAM;
  assign dist_fuse_read_valid = burn_phase ? burn_read_valid : walk_read_valid;
  assign dist_fuse_read_addr = burn_phase ? burn_read_addr : walk_read_addr;

  enf_repair_dist_load u_load (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .control_load_start       (walk_start),
      .control_load_base        (walk_base),
      .control_load_single      (walk_single),
      .load_control_busy        (walk_busy),
      .load_control_end_valid   (walk_end_valid),
      .load_control_end         (walk_end),
      .load_control_header_error(walk_header_error),
      .load_fuse_read_valid     (walk_read_valid),
      .load_fuse_read_addr      (walk_read_addr),
      .fuse_load_read_ready     (fuse_dist_read_ready && !burn_phase),
      .fuse_load_data_valid     (fuse_dist_data_valid && !burn_phase),
      .fuse_load_data           (fuse_dist_data),
      .load_parse_block_start   (parse_block_start),
      .load_parse_block_length  (parse_block_length),
      .load_parse_word_valid    (parse_word_valid),
      .load_parse_word          (parse_word),
      .parse_load_active        (parse_active),
      .parse_load_room_idle     (parse_room_idle),
      .parse_load_room_busy     (parse_room_busy),
      .parse_load_stopped       (parse_stopped)
  );

  enf_repair_dist_parse #(
      .NODE_COUNT(NODE_COUNT)
  ) u_parse (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .control_parse_clear    (parse_clear),
      .control_parse_remove   (parse_remove_q),
      .parse_control_idle     (parse_idle),
      .load_parse_block_start (parse_block_start),
      .load_parse_block_length(parse_block_length),
      .load_parse_word_valid  (parse_word_valid),
      .load_parse_word        (parse_word),
      .parse_load_active      (parse_active),
      .parse_load_room_idle   (parse_room_idle),
      .parse_load_room_busy   (parse_room_busy),
      .parse_load_stopped     (parse_stopped),
      .parse_ring_req         (parse_ring_req),
      .ring_parse_ready       (parse_ring_ready)
  );

  if (ENABLE_BIRA) begin : g_bira

    enf_repair_dist_analyze #(
        .NODE_COUNT(NODE_COUNT)
    ) u_analyze (
        .clk                               (clk),
        .rst_n                             (rst_n),
        .control_analyze_start             (analyze_start),
        .analyze_control_done              (analyze_done),
        .analyze_ring_req                  (analyze_ring_req),
        .ring_analyze_ready                (analyze_ring_ready),
        .ring_analyze_resp                 (ctrl_fuse_resp),
        .analyze_control_repair_count      (analyze_repair_count),
        .analyze_control_unrepairable_count(analyze_unrepairable_count),
        .analyze_control_skipped_count     (analyze_skipped_count),
        .analyze_control_record_bits       (analyze_record_bits),
        .analyze_control_record_words      (analyze_record_words),
        .burn_analyze_read_en              (burn_ram_read_en),
        .burn_analyze_read_addr            (burn_ram_read_addr),
        .analyze_burn_read_data            (burn_ram_read_data)
    );

    enf_repair_dist_burn u_burn (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .control_burn_start     (burn_start),
        .control_burn_base      (end_q[FuseAddrWidth-1:0]),
        .control_burn_length    (analyze_record_words[FuseAddrWidth-1:0]),
        .burn_control_done      (burn_done),
        .burn_control_error     (burn_error),
        .burn_analyze_read_en   (burn_ram_read_en),
        .burn_analyze_read_addr (burn_ram_read_addr),
        .analyze_burn_read_data (burn_ram_read_data),
        .burn_fuse_read_valid   (burn_read_valid),
        .burn_fuse_read_addr    (burn_read_addr),
        .fuse_burn_read_ready   (fuse_dist_read_ready && burn_phase),
        .fuse_burn_data_valid   (fuse_dist_data_valid && burn_phase),
        .fuse_burn_data         (fuse_dist_data),
        .burn_fuse_program_valid(dist_fuse_program_valid),
        .burn_fuse_program_addr (dist_fuse_program_addr),
        .burn_fuse_program_bit  (dist_fuse_program_bit),
        .fuse_burn_program_ready(fuse_dist_program_ready),
        .fuse_burn_program_done (fuse_dist_program_done)
    );

  end else begin : g_no_bira

    assign analyze_done = 1'b0;
    assign analyze_ring_req = '0;
    assign analyze_repair_count = '0;
    assign analyze_unrepairable_count = '0;
    assign analyze_skipped_count = '0;
    assign analyze_record_bits = '0;
    assign analyze_record_words = '0;
    assign burn_done = 1'b0;
    assign burn_error = 1'b0;
    assign burn_read_valid = 1'b0;
    assign burn_read_addr = '0;
    assign dist_fuse_program_valid = 1'b0;
    assign dist_fuse_program_addr = '0;
    assign dist_fuse_program_bit = '0;
    assign burn_ram_read_en = 1'b0;
    assign burn_ram_read_addr = '0;
    assign burn_ram_read_data = '0;

    // analyze and burn inputs that only the full build reads
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_bira;
    assign unused_bira = ^{
      analyze_start,
      analyze_ring_ready,
      burn_start,
      burn_ram_read_en,
      burn_ram_read_addr,
      burn_ram_read_data,
      fuse_dist_program_ready,
      fuse_dist_program_done,
      ctrl_fuse_resp.data
    };
    /* verilator lint_on UNUSEDSIGNAL */

  end

  // load figures
  assign load_phase = state_q == DIST_LOAD_CLEAR || state_q == DIST_LOAD_WALK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_count_q <= '0;
    end else if (load_phase || start_fire) begin
      // the start cycle of a command counts, as the first cycle out of reset does
      if (start_fire) begin
        load_count_q <= CounterWidth'(1);
      end else if (load_count_q != LoadCyclesMax) begin
        load_count_q <= load_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_cycles_q <= '0;
    end else if (state_q == DIST_LOAD_WALK && load_complete) begin
      load_cycles_q <= load_count_q;
    end
  end

  // status flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q          <= '0;
      load_done_q    <= 1'b0;
      load_error_q   <= 1'b0;
      header_error_q <= 1'b0;
    end else if (start_fire && queue_dist_command == CTRL_LOAD_FUSE) begin
      load_done_q    <= 1'b0;
      load_error_q   <= 1'b0;
      header_error_q <= 1'b0;
    end else if (state_q == DIST_LOAD_WALK && load_complete) begin
      end_q          <= walk_end_valid ? walk_end : end_q;
      load_done_q    <= 1'b1;
      load_error_q   <= parse_stopped;
      header_error_q <= walk_header_error;
    end else if (state_q == DIST_BURN_MERGE && merge_complete) begin
      end_q          <= walk_end_valid ? walk_end : end_q;
      header_error_q <= walk_header_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burn_done_q  <= 1'b0;
      burn_error_q <= 1'b0;
      no_space_q   <= 1'b0;
      refused_q    <= 1'b0;
    end else if (start_fire) begin
      if (queue_dist_command == CTRL_REPAIR_BURN) begin
        burn_done_q  <= 1'b0;
        burn_error_q <= 1'b0;
        no_space_q   <= 1'b0;
      end
      refused_q <= 1'b0;
    end else if (state_q == DIST_BURN_CHECK) begin
      burn_done_q <= !header_error_q && burn_nothing;
      no_space_q  <= !header_error_q && !burn_nothing && !burn_fits;
      refused_q   <= header_error_q;
    end else if (state_q == DIST_BURN_PROGRAM && burn_done) begin
      burn_error_q <= burn_error;
    end else if (state_q == DIST_BURN_MERGE && merge_complete) begin
      burn_done_q  <= !burn_error_q && !parse_stopped;
      burn_error_q <= burn_error_q || parse_stopped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_error_q <= 1'b0;
    end else if (start_fire) begin
      node_error_q <= 1'b0;
    end else if (ctrl_fuse_resp.valid && ctrl_fuse_resp.error) begin
      node_error_q <= 1'b1;
    end
  end

  // analyze figures
  always_comb begin
    block_words = '0;
    if (analyze_record_bits != '0) begin
      block_words = (analyze_record_words >= RecordWordsWidth'(BlockWordsMax)) ? BlockWordsMax :
          analyze_record_words[8:0] + 1'b1;
    end
  end

  assign free_words = FuseWordsTotal - end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      analyze_q <= '0;
    end else if (state_q == DIST_ANALYZE && analyze_done) begin
      analyze_q[0] <= {
        1'b0, analyze_skipped_count, analyze_unrepairable_count, analyze_repair_count
      };
      analyze_q[1] <= WordWidth'(analyze_record_bits);
      analyze_q[2] <= {7'd0, free_words, 7'd0, block_words};
    end
  end

  // completion events
  always_comb begin
    error_now = node_error_q;
    unique case (command_q)
      CTRL_LOAD_FUSE: error_now = error_now || load_error_q || header_error_q;
      CTRL_REPAIR_BURN:
      error_now = error_now || burn_error_q || no_space_q || refused_q || header_error_q;
      default: error_now = error_now;
    endcase
    if (!ENABLE_BIRA && command_q != CTRL_LOAD_FUSE) begin
      error_now = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
    end else begin
      done_q  <= finish;
      error_q <= finish && error_now;
    end
  end

  assign dist_queue_done = done_q;
  assign dist_status_end = end_q;
  assign dist_status_load_done = load_done_q;
  assign dist_status_load_error = load_error_q;
  assign dist_status_header_error = header_error_q;
  assign dist_status_busy = state_q != DIST_IDLE;
  assign dist_status_burn_done = burn_done_q;
  assign dist_status_burn_error = burn_error_q;
  assign dist_status_no_space = no_space_q;
  assign dist_status_node_error = node_error_q;
  assign dist_status_command = command_q;
  assign dist_regs_load_cycles = load_cycles_q;
  assign dist_regs_analyze = analyze_q;
  assign dist_regs_done = done_q;
  assign dist_regs_error = error_q;

endmodule

module enf_axis_credit_formal
  import enf_pkg::*;
  import enf_ingress_pkg::*;
#(
    parameter int unsigned NODE_COUNT   = 8,
    parameter int unsigned RING_DELAY   = 1,
    parameter bit          SINK_BOUNDED = 1'b0,
    parameter int unsigned SINK_WAIT    = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                           tp_in_valid,
    input logic           [WordWidth-1:0] tp_in_data,
    input enf_port_word_t                 tap_ingress_word,
    input logic                           tap_ingress_abort,
    input logic                           axis_in_tvalid,
    input logic           [WordWidth-1:0] axis_in_tdata,
    input logic                           axis_in_tlast,
    input logic                           axis_out_tready,

    input logic       [CounterWidth-1:0] regs_ingress_release_time,
    input logic       [CounterWidth-1:0] regs_ingress_stall_limit,
    input logic                          regs_ingress_lock_valid,
    input enf_owner_e                    regs_ingress_lock_owner,
    input logic                          regs_ingress_clear_errors,
    input logic       [   WordWidth-1:0] fuse_ingress_status,
    input logic       [   WordWidth-1:0] sched_ingress_status,

    input logic [RING_DELAY-1:0]                ring_rewrite,
    input logic [RING_DELAY-1:0][WordWidth-1:0] ring_rewrite_data,
    input logic                                 watch_start
);

  // spend to fifo push: frame and check registers, the ring, return filter and egress register
  localparam int unsigned PushLatency = RING_DELAY + 4;
  localparam int unsigned FlightWidth = CreditWidth + 2;
  // spend to credit pulse of a word with every credit's word ahead of it and the sink stalling
  // SINK_WAIT cycles before each transfer
  localparam int unsigned ReturnBound = PushLatency + 2 + CreditCount * (SINK_WAIT + 1);
  localparam int unsigned WatchWidth = 16;
  localparam int unsigned FifoDepth = 96;
  localparam int unsigned LevelWidth = $clog2(FifoDepth + 1);
  localparam int unsigned ResetStages = IngressResetStages;

  logic                                  ingress_rst_n;
  logic                                  ingress_released;
  enf_port_word_t                        axis_ingress_word;
  logic                                  ingress_axis_ready;
  logic                                  axis_ingress_credit;
  enf_ring_word_t                        ingress_ring_word;
  enf_ring_word_t                        ring_egress_word;
  enf_port_word_t                        egress_axis_word;
  logic                                  axis_egress_ready;
  // outputs outside these properties
  logic                                  axis_in_tready;
  logic                                  ingress_tap_ready;
  enf_owner_e                            ingress_regs_owner;
  enf_ingress_errors_t                   ingress_regs_errors;
  logic                                  ingress_regs_error_event;
  enf_ctrl_cmd_t                         ingress_fuse_command;
  logic                                  tp_out_valid;
  logic                [  WordWidth-1:0] tp_out_data;
  logic                                  axis_out_tvalid;
  logic                [  WordWidth-1:0] axis_out_tdata;
  logic                                  axis_out_tlast;

  logic                                  reset_seen;
  logic                                  checking;
  enf_ring_word_t      [ RING_DELAY-1:0] ring_q;
  logic                [PushLatency-1:0] spend_line_q;
  logic                [FlightWidth-1:0] spend_in_line;
  logic                [FlightWidth-1:0] held_at_port;
  logic                                  out_fire_previous_q;
  logic                                  refill_due_q;
  logic                                  out_fire;

  enf_ring_word_t      [ RING_DELAY-1:0] ring_d;
  enf_ring_word_t                        frame_word;
  enf_source_e                           frame_owner_source;
  logic                [   RING_DELAY:0] ring_context;
  logic                [ RING_DELAY-1:0] ring_spent;
  logic                                  check_context;
  logic                                  check_spent;
  logic                                  frame_context;
  logic                                  frame_spent;
  logic                                  running_q;

  logic                                  watch_active_q;
  logic                                  watch_leaving_q;
  logic                [ WatchWidth-1:0] watch_age_q;
  logic                [ WatchWidth-1:0] watch_ahead_q;
  logic                [ WatchWidth-1:0] watch_ahead_start;
  logic                [ WatchWidth-1:0] watch_limit_q;
  logic                [ WatchWidth-1:0] sink_wait_q;
  logic                                  watch_in_line;
  logic                                  watch_held;
  logic                                  watch_taken;
  logic                [ WatchWidth-1:0] watch_older_in_line;
  logic                [ WatchWidth-1:0] watch_budget;

  logic                [ResetStages-1:0] reset_stage_released;
  logic                                  fifo_ready;
  logic                [ LevelWidth-1:0] fifo_count;

  // reset as in the top level, the ingress leaves it four edges after the rest
  enf_reset_sync #(
      .STAGES(IngressResetStages)
  ) u_ingress_reset_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n  (ingress_rst_n),
      .rst_released(ingress_released)
  );

  enf_axis_in #(
      .ENABLE_AXIS(1'b1)
  ) u_axis_in (
      .clk               (clk),
      .rst_n             (ingress_rst_n),
      .rst_released      (ingress_released),
      .axis_in_tvalid    (axis_in_tvalid),
      .axis_in_tready    (axis_in_tready),
      .axis_in_tdata     (axis_in_tdata),
      .axis_in_tlast     (axis_in_tlast),
      .axis_ingress_word (axis_ingress_word),
      .ingress_axis_ready(ingress_axis_ready)
  );

  enf_ingress #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_AXIS(1'b1)
  ) u_ingress (
      .clk                      (clk),
      .rst_n                    (ingress_rst_n),
      .rst_released             (ingress_released),
      .tp_in_valid              (tp_in_valid),
      .tp_in_data               (tp_in_data),
      .tap_ingress_word         (tap_ingress_word),
      .ingress_tap_ready        (ingress_tap_ready),
      .tap_ingress_abort        (tap_ingress_abort),
      .axis_ingress_word        (axis_ingress_word),
      .ingress_axis_ready       (ingress_axis_ready),
      .axis_ingress_credit      (axis_ingress_credit),
      .regs_ingress_release_time(regs_ingress_release_time),
      .regs_ingress_stall_limit (regs_ingress_stall_limit),
      .regs_ingress_lock_valid  (regs_ingress_lock_valid),
      .regs_ingress_lock_owner  (regs_ingress_lock_owner),
      .regs_ingress_clear_errors(regs_ingress_clear_errors),
      .fuse_ingress_status      (fuse_ingress_status),
      .sched_ingress_status     (sched_ingress_status),
      .ingress_ring_word        (ingress_ring_word),
      .ingress_regs_owner       (ingress_regs_owner),
      .ingress_regs_errors      (ingress_regs_errors),
      .ingress_regs_error_event (ingress_regs_error_event),
      .ingress_fuse_command     (ingress_fuse_command)
  );

  // the ring as a fixed delay, one register a hop. A node keeps every word with its kind, source
  // and header, and may rewrite the data of a payload word (stream return field, status words).
  always_comb begin
    for (int unsigned hop = 0; hop < RING_DELAY; hop++) begin
      ring_d[hop] = hop == 0 ? ingress_ring_word : ring_q[hop-1];
      if (ring_rewrite[hop] && ring_d[hop].valid && ring_d[hop].kind == KIND_PAYLOAD) begin
        ring_d[hop].data = ring_rewrite_data[hop];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
    end else begin
      ring_q <= ring_d;
    end
  end

  assign ring_egress_word = ring_q[RING_DELAY-1];

  enf_egress u_egress (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_egress_word (ring_egress_word),
      .tp_out_valid     (tp_out_valid),
      .tp_out_data      (tp_out_data),
      .egress_axis_word (egress_axis_word),
      .axis_egress_ready(axis_egress_ready)
  );

  enf_axis_out #(
      .ENABLE_AXIS(1'b1)
  ) u_axis_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .egress_axis_word   (egress_axis_word),
      .axis_egress_ready  (axis_egress_ready),
      .axis_out_tvalid    (axis_out_tvalid),
      .axis_out_tready    (axis_out_tready),
      .axis_out_tdata     (axis_out_tdata),
      .axis_out_tlast     (axis_out_tlast),
      .axis_ingress_credit(axis_ingress_credit)
  );

  // the trace starts in reset
  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  always_comb begin
    assume (reset_seen || !rst_n);
  end

  assign checking = rst_n && reset_seen;

  // spends on their way to the fifo
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spend_line_q <= '0;
    end else begin
      spend_line_q <= {spend_line_q[PushLatency-2:0], u_ingress.frame_owner_spend};
    end
  end

  always_comb begin
    spend_in_line = '0;
    for (int unsigned stage = 0; stage < PushLatency; stage++) begin
      spend_in_line = spend_in_line + FlightWidth'(spend_line_q[stage]);
    end
  end

  // words from the fifo to the returned credit
  assign held_at_port = FlightWidth'(u_axis_out.g_fifo.fifo_count) +
      FlightWidth'(u_axis_out.g_fifo.out_valid_q) + FlightWidth'(axis_ingress_credit);

  // a word taken by the sink, and a cycle with the sink ready and words in the fifo
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_fire_previous_q <= 1'b0;
      refill_due_q        <= 1'b0;
    end else begin
      out_fire_previous_q <= out_fire;
      refill_due_q        <= axis_out_tready && u_axis_out.g_fifo.fifo_count != '0;
    end
  end

  assign out_fire = axis_out_tvalid && axis_out_tready;

  // the first cycle after a reset, the fifo still shows not ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // return filter decision for every word on its way, from the packet context ahead of it
  function automatic logic word_returned(input enf_ring_word_t word, input logic context_ahead);
    enf_header_t header;
    header = enf_header_t'(word.data);
    if (!word.valid) begin
      return 1'b0;
    end
    unique case (word.kind)
      KIND_HEADER:  return header.ret;
      KIND_PAYLOAD: return context_ahead;
      KIND_TRAILER: return context_ahead;
      default:      return 1'b0;
    endcase
  endfunction

  function automatic logic context_after(input enf_ring_word_t word, input logic context_ahead);
    enf_header_t header;
    header = enf_header_t'(word.data);
    if (!word.valid) begin
      return context_ahead;
    end
    unique case (word.kind)
      KIND_HEADER:  return header.ret;
      KIND_TRAILER: return 1'b0;
      default:      return context_ahead;
    endcase
  endfunction

  always_comb begin
    frame_word        = '0;
    frame_word.valid  = u_ingress.frame_check_word_q.valid;
    frame_word.kind   = u_ingress.frame_check_word_q.kind;
    frame_word.source = u_ingress.frame_check_word_q.source;
    frame_word.data   = u_ingress.frame_check_word_q.data;
  end

  always_comb begin
    ring_context[RING_DELAY] = u_egress.filter_packet_return_q;
    for (int hop = RING_DELAY - 1; hop >= 0; hop--) begin
      ring_spent[hop] = word_returned(ring_q[hop], ring_context[hop+1]) &&
          ring_q[hop].source == SRC_AXIS;
      ring_context[hop] = context_after(ring_q[hop], ring_context[hop+1]);
    end
    check_spent = word_returned(ingress_ring_word, ring_context[0]) &&
        ingress_ring_word.source == SRC_AXIS;
    check_context = context_after(ingress_ring_word, ring_context[0]);
    frame_spent = word_returned(frame_word, check_context) && frame_word.source == SRC_AXIS;
    frame_context = context_after(frame_word, check_context);
  end

  // cycles the sink has held the offered word back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_wait_q <= '0;
    end else if (axis_out_tvalid && !axis_out_tready) begin
      sink_wait_q <= sink_wait_q + 1'b1;
    end else begin
      sink_wait_q <= '0;
    end
  end

  // one spent credit followed to its return, behind the words spent before it and not yet taken
  assign watch_ahead_start = WatchWidth'(spend_in_line) +
      WatchWidth'(u_axis_out.g_fifo.fifo_count) + WatchWidth'(u_axis_out.g_fifo.out_valid_q) -
      WatchWidth'(out_fire);

  assign watch_in_line = watch_active_q && watch_age_q <= WatchWidth'(PushLatency);
  assign watch_held = watch_active_q && !watch_in_line && !watch_leaving_q;
  assign watch_taken = watch_held && watch_ahead_q == '0 && out_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_active_q  <= 1'b0;
      watch_leaving_q <= 1'b0;
      watch_age_q     <= '0;
      watch_ahead_q   <= '0;
      watch_limit_q   <= '0;
    end else if (!watch_active_q) begin
      if (watch_start && u_ingress.frame_owner_spend) begin
        watch_active_q <= 1'b1;
        watch_age_q <= WatchWidth'(1);
        watch_ahead_q <= watch_ahead_start;
        watch_limit_q  <= WatchWidth'(PushLatency + 2) +
            (watch_ahead_start + 1'b1) * WatchWidth'(SINK_WAIT + 1);
      end
    end else begin
      watch_age_q <= watch_age_q + 1'b1;
      if (watch_leaving_q) begin
        watch_active_q  <= 1'b0;
        watch_leaving_q <= 1'b0;
      end else if (watch_taken) begin
        watch_leaving_q <= 1'b1;
      end else if (out_fire) begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end
  end

  // spends ahead of the watched one in the line, and the cycles it may still take
  always_comb begin
    watch_older_in_line = '0;
    for (int unsigned stage = 0; stage < PushLatency; stage++) begin
      if (WatchWidth'(stage) >= watch_age_q) begin
        watch_older_in_line = watch_older_in_line + WatchWidth'(spend_line_q[stage]);
      end
    end
  end

  assign watch_budget = watch_age_q + (watch_ahead_q + 1'b1) * WatchWidth'(SINK_WAIT + 1) +
      WatchWidth'(!u_axis_out.g_fifo.out_valid_q);

  // the sink holds a word back for at most SINK_WAIT cycles
  if (SINK_BOUNDED) begin : g_sink_bounded
    always_comb begin
      assume (!(axis_out_tvalid && !axis_out_tready) || sink_wait_q < WatchWidth'(SINK_WAIT));
    end
  end

  // properties
  always_comb begin
    if (checking) begin
      f_push_at_spend : assert (egress_axis_word.valid == spend_line_q[PushLatency-1]);
      f_never_full : assert (!egress_axis_word.valid || axis_egress_ready);
      f_credit_loop :
      assert (FlightWidth'(u_ingress.u_owner.credit_count_q) -
          FlightWidth'(u_ingress.u_owner.credit_spend_q) + spend_in_line + held_at_port ==
          FlightWidth'(CreditCount));
      f_credit_per_word : assert (axis_ingress_credit == out_fire_previous_q);
      f_port_refilled : assert (!refill_due_q || axis_out_tvalid);
    end
  end

  // induction lemmas of the ingress
  assign frame_owner_source = source_of_owner(u_ingress.u_owner.owner_q);
  assign reset_stage_released = u_ingress_reset_sync.release_q;
  assign fifo_ready = u_axis_out.g_fifo.u_fifo.push_ready_q;
  assign fifo_count = u_axis_out.g_fifo.fifo_count;

  always_comb begin
    if (checking) begin
      f_reset_release : assert (ingress_released == ingress_rst_n);
      f_frame_owner :
      assert (u_ingress.u_frame.state_q == FRAME_IDLE ||
          (u_ingress.u_owner.owner_q != OWNER_NONE &&
          u_ingress.u_frame.packet_source_q == frame_owner_source));
      f_frame_context :
      assert (u_ingress.u_frame.state_q != FRAME_BODY ||
          frame_context == u_ingress.u_frame.packet_return_q);
      f_credit_range :
      assert (u_ingress.u_owner.credit_count_q <= CreditCount &&
          (!u_ingress.u_owner.credit_spend_q || u_ingress.u_owner.credit_count_q != '0));
      f_spend_registered : assert (u_ingress.u_owner.credit_spend_q == spend_line_q[0]);
    end
  end

  // induction lemmas of the words in flight, one spend for every word that the filter returns
  always_comb begin
    if (checking) begin
      f_frame_spent : assert (frame_spent == spend_line_q[0]);
      f_check_spent : assert (check_spent == spend_line_q[1]);
      f_filter_spent :
      assert ((u_egress.filter_crc_word_c1.valid &&
          u_egress.filter_crc_word_c1.source == SRC_AXIS) == spend_line_q[RING_DELAY+2]);
      f_fifo_ready :
      assert (running_q ? fifo_ready == (fifo_count != LevelWidth'(FifoDepth)) :
          spend_line_q == '0);
    end
  end

  for (genvar stage = 1; stage < ResetStages; stage++) begin : g_reset_stage
    always_comb begin
      if (checking) begin
        f_reset_order : assert (!reset_stage_released[stage] || reset_stage_released[stage-1]);
      end
    end
  end

  for (genvar hop = 0; hop < RING_DELAY; hop++) begin : g_hop
    always_comb begin
      if (checking) begin
        f_ring_spent : assert (ring_spent[hop] == spend_line_q[hop+2]);
      end
    end
  end

  // a watched credit returns within the bound
  if (SINK_BOUNDED) begin : g_return_bound
    always_comb begin
      if (checking) begin
        f_credit_return : assert (!watch_active_q || watch_age_q <= watch_limit_q);
        f_return_bound : assert (!watch_active_q || watch_limit_q <= WatchWidth'(ReturnBound));
        f_watch_pulse : assert (!watch_leaving_q || (watch_active_q && axis_ingress_credit));
        f_watch_line :
        assert (!watch_in_line || (spend_line_q[watch_age_q-1'b1] &&
            watch_ahead_q == watch_older_in_line + WatchWidth'(u_axis_out.g_fifo.fifo_count) +
            WatchWidth'(u_axis_out.g_fifo.out_valid_q) &&
            WatchWidth'(PushLatency + 2) + (watch_ahead_q + 1'b1) * WatchWidth'(SINK_WAIT + 1) <=
            watch_limit_q));
        f_watch_held :
        assert (!watch_held || (watch_ahead_q < WatchWidth'(CreditCount) &&
            watch_ahead_q + 1'b1 <= WatchWidth'(u_axis_out.g_fifo.fifo_count) +
            WatchWidth'(u_axis_out.g_fifo.out_valid_q)));
        f_watch_budget : assert (!watch_held || watch_budget <= watch_limit_q + sink_wait_q);
        f_sink_wait :
        assert (sink_wait_q <= WatchWidth'(SINK_WAIT) &&
            (sink_wait_q == '0 || u_axis_out.g_fifo.out_valid_q));
        f_watch_age : assert (!watch_active_q || watch_age_q != '0);
      end
    end

    always_comb begin
      if (checking) begin
        c_watch_returned :
        cover (watch_leaving_q && watch_limit_q > WatchWidth'(PushLatency + 2 + SINK_WAIT + 1));
        c_watch_stalled : cover (watch_held && sink_wait_q == WatchWidth'(SINK_WAIT));
      end
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_word_returned : cover (axis_out_tvalid && axis_out_tready && axis_out_tlast);
      c_credits_out :
      cover (u_ingress.u_owner.credit_count_q == CreditCount - CreditWidth'(4) &&
          axis_ingress_credit);
      c_ring_spent : cover (ring_spent == '1);
    end
  end

endmodule

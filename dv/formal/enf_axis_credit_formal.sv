module enf_axis_credit_formal
  import enf_pkg::*;
  import enf_ingress_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 8,
    parameter int unsigned RING_DELAY = 1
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
    input logic       [   WordWidth-1:0] sched_ingress_status
);

  // spend to fifo push: frame and check registers, the ring, return filter and egress register
  localparam int unsigned PushLatency = RING_DELAY + 4;
  localparam int unsigned FlightWidth = CreditWidth + 2;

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

  // the ring as a fixed delay, one register a hop that keeps every word and its header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= '0;
    end else begin
      ring_q[0] <= ingress_ring_word;
      for (int unsigned hop = 1; hop < RING_DELAY; hop++) begin
        ring_q[hop] <= ring_q[hop-1];
      end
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
      out_fire_previous_q <= axis_out_tvalid && axis_out_tready;
      refill_due_q        <= axis_out_tready && u_axis_out.g_fifo.fifo_count != '0;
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

  // reachability
  always_comb begin
    if (checking) begin
      c_word_returned : cover (axis_out_tvalid && axis_out_tready && axis_out_tlast);
      c_credits_out :
      cover (u_ingress.u_owner.credit_count_q == CreditCount - CreditWidth'(4) &&
          axis_ingress_credit);
    end
  end

endmodule

module enf_ingress_checker
  import enf_pkg::*;
  import enf_ingress_pkg::*;
#(
    parameter bit ENABLE_AXIS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic tp_in_valid,
    input logic tap_ingress_valid,
    input logic ingress_tap_ready,
    input logic tap_ingress_abort,
    input logic axis_ingress_valid,
    input logic ingress_axis_ready,
    input logic axis_ingress_credit,

    input logic       [CounterWidth-1:0] regs_ingress_release_time,
    input logic                          regs_ingress_lock_valid,
    input enf_owner_e                    regs_ingress_lock_owner,

    input enf_ring_word_t ingress_ring_word,
    input enf_owner_e     ingress_regs_owner,
    input logic           ingress_fuse_command_valid,

    input enf_owner_e                          owner_current,
    input enf_ingress_port_t                   frame_check_word_q,
    input logic                                frame_owner_busy,
    input logic                                frame_owner_spend,
    input logic              [CreditWidth-1:0] credit_count,
    input logic                                credit_spend_q
);

  // the checker samples the reset synchronously in disable iff, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic                          ring_open_q;
  logic        [LengthWidth-1:0] ring_length_q;
  logic        [  LengthWidth:0] ring_count_q;
  enf_source_e                   ring_source_q;
  logic                          ring_header;
  logic                          ring_payload;
  logic                          ring_trailer;

  logic                          port_return_q;
  logic                          port_returned_word;
  logic                          credit_return_q;
  logic        [  CreditWidth:0] credit_track_q;

  logic                          test_port_accept;
  logic                          reset_seen;
  logic                          checking;

  enf_owner_e                    grant_expected;
  enf_owner_e                    grant_expected_q;
  enf_owner_e                    owner_previous_q;
  logic                          source_idle;
  logic        [ CounterWidth:0] idle_run_q;
  logic        [ CounterWidth:0] release_threshold;
  logic                          release_due;
  logic                          release_due_q;
  logic                          abort_due_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  assign checking = rst_n && reset_seen;

  assign test_port_accept = tp_in_valid && owner_current == OWNER_TEST_PORT;

  // ownership
  a_one_owner :
  assert property (@(posedge clk) disable iff (!checking) $onehot0(
      {test_port_accept, ingress_tap_ready, ingress_axis_ready}
  ));

  a_owner_handover :
  assert property (@(posedge clk) disable iff (!checking) ingress_regs_owner != $past(
      ingress_regs_owner
  ) |-> $past(
      ingress_regs_owner
  ) == OWNER_NONE || ingress_regs_owner == OWNER_NONE);

  a_tap_ready_owner :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_tap_ready |-> ingress_regs_owner == OWNER_TAP ||
      (ingress_regs_owner == OWNER_NONE && tap_ingress_valid));

  a_axis_ready_owner :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_axis_ready |-> ingress_regs_owner == OWNER_AXIS ||
      (ingress_regs_owner == OWNER_NONE && axis_ingress_valid));

  a_tap_ready_abort :
  assert property (@(posedge clk) disable iff (!checking) ingress_tap_ready |-> !tap_ingress_abort);

  a_tap_abort_release :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_regs_owner == OWNER_TAP && tap_ingress_abort |=> ingress_regs_owner == OWNER_NONE);

  // grant by priority under the lock
  always_comb begin
    grant_expected = OWNER_NONE;
    if (tp_in_valid &&
        (!regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_TEST_PORT)) begin
      grant_expected = OWNER_TEST_PORT;
    end else if (tap_ingress_valid && !tap_ingress_abort &&
        (!regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_TAP)) begin
      grant_expected = OWNER_TAP;
    end else if (ENABLE_AXIS && axis_ingress_valid &&
        (!regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_AXIS)) begin
      grant_expected = OWNER_AXIS;
    end
  end

  // idle run of the owner outside a packet, a release time of 0 acts as 1
  always_comb begin
    unique case (ingress_regs_owner)
      OWNER_TEST_PORT: source_idle = !tp_in_valid;
      OWNER_TAP:       source_idle = !tap_ingress_valid;
      OWNER_AXIS:      source_idle = !axis_ingress_valid;
      default:         source_idle = 1'b0;
    endcase
  end

  assign release_threshold = (regs_ingress_release_time == '0) ? (CounterWidth + 1)'(1) :
      {1'b0, regs_ingress_release_time};
  assign release_due = source_idle && !frame_owner_busy && idle_run_q + 1'b1 >= release_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q       <= '0;
      owner_previous_q <= OWNER_NONE;
      grant_expected_q <= OWNER_NONE;
      release_due_q    <= 1'b0;
      abort_due_q      <= 1'b0;
    end else begin
      if (source_idle && !frame_owner_busy && !release_due) begin
        idle_run_q <= (idle_run_q == '1) ? idle_run_q : idle_run_q + 1'b1;
      end else begin
        idle_run_q <= '0;
      end
      owner_previous_q <= ingress_regs_owner;
      grant_expected_q <= grant_expected;
      release_due_q    <= ingress_regs_owner != OWNER_NONE && release_due;
      abort_due_q      <= ingress_regs_owner == OWNER_TAP && tap_ingress_abort;
    end
  end

  a_grant_order :
  assert property (@(posedge clk) disable iff (!checking)
      owner_previous_q == OWNER_NONE |-> ingress_regs_owner == grant_expected_q);

  a_release_after_idle :
  assert property (@(posedge clk) disable iff (!checking)
      release_due_q |-> ingress_regs_owner == OWNER_NONE);

  a_owner_kept :
  assert property (@(posedge clk) disable iff (!checking)
      owner_previous_q != OWNER_NONE && !release_due_q && !abort_due_q |->
      ingress_regs_owner == owner_previous_q);

  if (!ENABLE_AXIS) begin : g_axis_disabled
    a_axis_disabled :
    assert property (@(posedge clk) disable iff (!checking) !ingress_axis_ready);
  end

  // no handshake while in reset
  a_reset_ready :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !rst_n |-> !ingress_tap_ready && !ingress_axis_ready);

  // source tags
  a_port_source :
  assert property (@(posedge clk) disable iff (!checking) frame_check_word_q.valid |-> $past(
      owner_current
  ) != OWNER_NONE && source_of_owner(
      $past(owner_current)
  ) == frame_check_word_q.source);

  a_ring_source :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_ring_word.valid |-> ingress_ring_word.source == $past(
      frame_check_word_q.source
  ));

  // output framing
  assign ring_header  = ingress_ring_word.valid && ingress_ring_word.kind == KIND_HEADER;
  assign ring_payload = ingress_ring_word.valid && ingress_ring_word.kind == KIND_PAYLOAD;
  assign ring_trailer = ingress_ring_word.valid && ingress_ring_word.kind == KIND_TRAILER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_open_q   <= 1'b0;
      ring_length_q <= '0;
      ring_count_q  <= '0;
      ring_source_q <= SRC_TEST_PORT;
    end else if (ring_header) begin
      ring_open_q   <= 1'b1;
      ring_length_q <= ingress_ring_word.data[LengthWidth-1:0];
      ring_count_q  <= '0;
      ring_source_q <= ingress_ring_word.source;
    end else if (ring_payload) begin
      ring_count_q <= ring_count_q + 1'b1;
    end else if (ring_trailer) begin
      ring_open_q <= 1'b0;
    end
  end

  a_header_error_dropped :
  assert property (@(posedge clk) disable iff (!checking)
      frame_check_word_q.error inside {ERR_OPCODE, ERR_DEST, ERR_RESERVED, ERR_LENGTH,
      ERR_STATUS_NORET} |-> !frame_check_word_q.valid);

  a_truncated_trailer :
  assert property (@(posedge clk) disable iff (!checking)
      frame_check_word_q.valid && frame_check_word_q.truncated |->
      frame_check_word_q.kind == KIND_TRAILER ##1 !ingress_ring_word.trailer_ok);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!checking)
      !ingress_ring_word.valid |-> ingress_ring_word == '0);

  a_kind_defined :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_ring_word.valid |-> ingress_ring_word.kind != KIND_NONE);

  a_trailer_ok_kind :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_ring_word.trailer_ok |-> ingress_ring_word.kind == KIND_TRAILER);

  a_header_first :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_ring_word.valid && !ring_open_q |-> ring_header);

  a_single_header :
  assert property (@(posedge clk) disable iff (!checking) ring_open_q |-> !ring_header);

  a_packet_source :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_ring_word.valid && ring_open_q |-> ingress_ring_word.source == ring_source_q);

  a_payload_length :
  assert property (@(posedge clk) disable iff (!checking)
      ring_payload |-> ring_count_q < (LengthWidth + 1)'(ring_length_q));

  a_trailer_complete :
  assert property (@(posedge clk) disable iff (!checking)
      ring_trailer && ingress_ring_word.trailer_ok |->
      ring_count_q == (LengthWidth + 1)'(ring_length_q));

  // credits, tracked from the port register one cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_return_q <= 1'b0;
    end else if (frame_check_word_q.valid && frame_check_word_q.kind == KIND_HEADER) begin
      port_return_q <= frame_check_word_q.data[19];
    end
  end

  assign port_returned_word = frame_check_word_q.valid && frame_check_word_q.source == SRC_AXIS &&
      (frame_check_word_q.kind == KIND_HEADER ? frame_check_word_q.data[19] : port_return_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_return_q <= 1'b0;
      credit_track_q  <= (CreditWidth + 1)'(CreditCount);
    end else begin
      credit_return_q <= axis_ingress_credit;
      credit_track_q  <= credit_track_q + credit_return_q - port_returned_word;
    end
  end

  a_credit_admit :
  assert property (@(posedge clk) disable iff (!checking) port_returned_word |-> credit_track_q != '0);

  a_credit_track_limit :
  assert property (@(posedge clk) disable iff (!checking)
      credit_track_q <= (CreditWidth + 1)'(CreditCount));

  a_credit_limit :
  assert property (@(posedge clk) disable iff (!checking) credit_count <= CreditCount);

  a_credit_spend :
  assert property (@(posedge clk) disable iff (!checking) frame_owner_spend |-> credit_count != '0);

  // the spend of the cycle before is not yet taken from the count
  a_credit_effective :
  assert property (@(posedge clk) disable iff (!checking)
      frame_owner_spend |-> credit_count != CreditWidth'(credit_spend_q));

  // the egress returns no credit it was not given
  a_credit_return :
  assert property (@(posedge clk) disable iff (!checking)
      axis_ingress_credit |-> credit_count != CreditCount || frame_owner_spend);

  a_fuse_command_pulse :
  assert property (@(posedge clk) disable iff (!checking)
      ingress_fuse_command_valid |=> !ingress_fuse_command_valid);

  c_tap_axis_same_cycle :
  cover property (@(posedge clk) disable iff (!checking)
      tap_ingress_valid && axis_ingress_valid && owner_current == OWNER_NONE);

  c_lock_to_port :
  cover property (@(posedge clk) disable iff (!checking)
      regs_ingress_lock_valid && regs_ingress_lock_owner != OWNER_NONE &&
      owner_current == regs_ingress_lock_owner);

endmodule

bind enf_ingress enf_ingress_checker #(
    .ENABLE_AXIS(ENABLE_AXIS)
) u_enf_ingress_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .tp_in_valid               (tp_in_valid),
    .tap_ingress_valid         (tap_ingress_word.valid),
    .ingress_tap_ready         (ingress_tap_ready),
    .tap_ingress_abort         (tap_ingress_abort),
    .axis_ingress_valid        (axis_ingress_word.valid),
    .ingress_axis_ready        (ingress_axis_ready),
    .axis_ingress_credit       (axis_ingress_credit),
    .regs_ingress_release_time (regs_ingress_release_time),
    .regs_ingress_lock_valid   (regs_ingress_lock_valid),
    .regs_ingress_lock_owner   (regs_ingress_lock_owner),
    .ingress_ring_word         (ingress_ring_word),
    .ingress_regs_owner        (ingress_regs_owner),
    .ingress_fuse_command_valid(ingress_fuse_command.valid),
    .owner_current             (owner_current),
    .frame_check_word_q        (frame_check_word_q),
    .frame_owner_busy          (frame_owner_busy),
    .frame_owner_spend         (frame_owner_spend),
    .credit_count              (u_owner.credit_count_q),
    .credit_spend_q            (u_owner.credit_spend_q)
);

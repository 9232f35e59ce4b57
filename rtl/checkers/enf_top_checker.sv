module enf_top_checker
  import enf_pkg::*;
  import enf_ingress_pkg::*;
#(
    parameter int unsigned NODE_COUNT  = 64,
    parameter bit          ENABLE_AXIS = 1'b1
) (
    input logic                             clk,
    input logic                             rst_n,
    input enf_owner_e                       ingress_regs_owner,
    input logic                             regs_ingress_lock_valid,
    input enf_owner_e                       regs_ingress_lock_owner,
    input logic                             tap_ingress_valid,
    input logic                             ingress_tap_ready,
    input logic                             tap_ingress_abort,
    input logic                             axis_ingress_valid,
    input logic                             ingress_axis_ready,
    input enf_ring_word_t                   ring_head_word,
    input enf_ring_word_t                   ring_tail_word,
    input logic                             tp_out_valid,
    input logic           [  WordWidth-1:0] tp_out_data,
    input logic                             egress_axis_valid,
    // read only with the stream port built in
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                             axis_egress_ready,
    input logic                             axis_out_tvalid,
    input logic                             axis_out_tready,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             axis_ingress_credit,
    input logic                             ingress_credit_spend,
    input logic                             ingress_credit_spend_q,
    input logic           [CreditWidth-1:0] ingress_credit_count_q,
    input logic                             ingress_rst_n,
    input logic                             tp_in_valid,
    input logic                             axis_in_tvalid,
    input logic                             axis_in_tready,
    input logic                             apb_psel,
    input logic                             apb_penable,
    input logic                             apb_pready
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned OutputLatency = NODE_COUNT + 2;
  // spend to egress fifo push: frame and check registers, the ring, filter and egress register
  localparam int unsigned PushLatency = NODE_COUNT + 4;
  localparam int unsigned ReturnBound = PushLatency + 99;
  localparam int unsigned SettleWidth = $clog2(OutputLatency + 1);

  typedef struct packed {
    logic                 valid;
    enf_kind_e            kind;
    logic                 trailer_ok;
    enf_source_e          source;
    logic                 returned;
    logic [WordWidth-1:0] data;
  } head_record_t;

  logic                           reset_seen;
  logic                           checks_off;
  logic         [SettleWidth-1:0] settle_count_q;
  logic                           ring_settled;
  logic                           output_settled;

  // only the return flag of the header is read here
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                    head_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           head_open_q;
  logic                           head_return_q;
  enf_source_e                    head_source_q;
  head_record_t                   head_record;
  head_record_t                   head_history_q     [OutputLatency];
  // each tap of the history reads only some fields
  /* verilator lint_off UNUSEDSIGNAL */
  head_record_t                   tail_expected;
  head_record_t                   output_expected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           output_to_tp;
  logic                           output_to_axis;
  logic                           head_axis_returned;
  int unsigned                    credit_head_q;
  int unsigned                    credit_spent_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  assign checks_off = !rst_n || !reset_seen;

  // cycles since reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (!output_settled) begin
      settle_count_q <= settle_count_q + 1'b1;
    end
  end

  assign ring_settled = settle_count_q >= SettleWidth'(NODE_COUNT);
  assign output_settled = settle_count_q == SettleWidth'(OutputLatency);

  // framing at the head
  assign head_header = enf_header_t'(ring_head_word.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_open_q   <= 1'b0;
      head_return_q <= 1'b0;
      head_source_q <= SRC_TEST_PORT;
    end else if (ring_head_word.valid && ring_head_word.kind == KIND_HEADER) begin
      head_open_q   <= 1'b1;
      head_return_q <= head_header.ret;
      head_source_q <= ring_head_word.source;
    end else if (ring_head_word.valid && ring_head_word.kind == KIND_TRAILER) begin
      head_open_q   <= 1'b0;
      head_return_q <= 1'b0;
    end
  end

  always_comb begin
    head_record            = '0;
    head_record.valid      = ring_head_word.valid;
    head_record.kind       = ring_head_word.kind;
    head_record.trailer_ok = ring_head_word.trailer_ok;
    head_record.source     = ring_head_word.source;
    head_record.data       = ring_head_word.data;
    if (ring_head_word.valid && ring_head_word.kind == KIND_HEADER) begin
      head_record.returned = head_header.ret;
    end else if (ring_head_word.valid) begin
      head_record.returned = head_return_q;
    end
  end

  // head words, one entry per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < OutputLatency; index++) begin
        head_history_q[index] <= '0;
      end
    end else begin
      head_history_q[0] <= head_record;
      for (int unsigned index = 1; index < OutputLatency; index++) begin
        head_history_q[index] <= head_history_q[index-1];
      end
    end
  end

  assign tail_expected = head_history_q[NODE_COUNT-1];
  assign output_expected = head_history_q[OutputLatency-1];
  assign output_to_tp    = output_expected.valid && output_expected.returned &&
      (output_expected.source == SRC_TEST_PORT || output_expected.source == SRC_TAP);
  assign output_to_axis  = output_expected.valid && output_expected.returned &&
      output_expected.source == SRC_AXIS;

  // egress credits, counted from the words at the head and from the spends at admission
  assign head_axis_returned = head_record.valid && head_record.returned &&
      head_record.source == SRC_AXIS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_head_q  <= 0;
      credit_spent_q <= 0;
    end else begin
      credit_head_q  <= credit_head_q + 32'(head_axis_returned) - 32'(axis_ingress_credit);
      credit_spent_q <= credit_spent_q + 32'(ingress_credit_spend) - 32'(axis_ingress_credit);
    end
  end

  a_credit_after_word :
  assert property (@(posedge clk) disable iff (checks_off)
    axis_ingress_credit |-> credit_head_q != 0);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (checks_off)
    credit_head_q <= 32'(CreditCount) && credit_head_q <= credit_spent_q);

  a_credit_count :
  assert property (@(posedge clk) disable iff (checks_off)
    32'(ingress_credit_count_q) - 32'(ingress_credit_spend_q) + credit_spent_q ==
    32'(CreditCount));

  if (ENABLE_AXIS) begin : g_axis_credit
    logic        [PushLatency-1:0] spend_line_q;
    int unsigned                   spend_in_line;
    int unsigned                   held_at_port_q;
    int unsigned                   quiet_q;

    // spends on their way to the egress fifo, and words between the fifo and the port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        spend_line_q   <= '0;
        held_at_port_q <= 0;
      end else begin
        spend_line_q <= {spend_line_q[PushLatency-2:0], ingress_credit_spend};
        held_at_port_q <= held_at_port_q + 32'(egress_axis_valid && axis_egress_ready) -
            32'(axis_out_tvalid && axis_out_tready);
      end
    end

    assign spend_in_line = $countones(spend_line_q);

    // cycles with the sink ready and nothing spent
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiet_q <= 0;
      end else if (!axis_out_tready || ingress_credit_spend) begin
        quiet_q <= 0;
      end else if (quiet_q < ReturnBound) begin
        quiet_q <= quiet_q + 1;
      end
    end

    a_push_at_spend :
    assert property (@(posedge clk) disable iff (checks_off)
      egress_axis_valid == spend_line_q[PushLatency-1]);

    a_credit_loop :
    assert property (@(posedge clk) disable iff (checks_off)
      32'(ingress_credit_count_q) - 32'(ingress_credit_spend_q) + spend_in_line + held_at_port_q +
      32'(axis_ingress_credit) == 32'(CreditCount));

    // every credit is back within the fifo depth and the loop latency of steady sink ready
    a_credits_return :
    assert property (@(posedge clk) disable iff (checks_off)
      quiet_q >= ReturnBound |-> ingress_credit_count_q == CreditCount);
  end

  if (!ENABLE_AXIS) begin : g_no_axis_credit
    a_no_spend :
    assert property (@(posedge clk) disable iff (checks_off)
      !ingress_credit_spend && !axis_ingress_credit);
  end

  c_credit_empty :
  cover property (@(posedge clk) disable iff (checks_off) ingress_credit_count_q == '0);

  // ownership
  a_owner_through_none :
  assert property (@(posedge clk) disable iff (checks_off) ingress_regs_owner != $past(
      ingress_regs_owner
  ) && $past(
      ingress_regs_owner
  ) != OWNER_NONE |-> ingress_regs_owner == OWNER_NONE);

  a_owner_lock :
  assert property (@(posedge clk) disable iff (checks_off) ingress_regs_owner != $past(
      ingress_regs_owner
  ) && ingress_regs_owner != OWNER_NONE && $past(
      regs_ingress_lock_valid
  ) |-> ingress_regs_owner == $past(
      regs_ingress_lock_owner
  ));

  a_one_port_transfers :
  assert property (@(posedge clk) disable iff (checks_off)
    !(tap_ingress_valid && ingress_tap_ready && axis_ingress_valid && ingress_axis_ready));

  a_tap_ready_owner :
  assert property (@(posedge clk) disable iff (checks_off)
    ingress_tap_ready |-> ingress_regs_owner inside {OWNER_NONE, OWNER_TAP});

  // the owner takes a word every cycle, so the bridge fifo drains far faster than tck fills it
  a_tap_owner_takes_word :
  assert property (@(posedge clk) disable iff (checks_off)
    ingress_regs_owner == OWNER_TAP && tap_ingress_valid && !tap_ingress_abort |->
    ingress_tap_ready);

  a_axis_ready_owner :
  assert property (@(posedge clk) disable iff (checks_off)
    ingress_axis_ready |-> ingress_regs_owner inside {OWNER_NONE, OWNER_AXIS});

  if (!ENABLE_AXIS) begin : g_no_axis
    a_axis_never_owns :
    assert property (@(posedge clk) disable iff (checks_off) ingress_regs_owner != OWNER_AXIS);
  end

  // the head word passed the two ingress registers under its own port
  a_head_source_owner :
  assert property (@(posedge clk) disable iff (checks_off) ring_head_word.valid |-> owner_of_source(
      ring_head_word.source
  ) == ingress_regs_owner || owner_of_source(
      ring_head_word.source
  ) == $past(
      ingress_regs_owner
  ) || owner_of_source(
      ring_head_word.source
  ) == $past(
      ingress_regs_owner, 2
  ));

  // framing at the head
  a_head_word_legal :
  assert property (@(posedge clk) disable iff (checks_off)
    ring_head_word.valid |->
    ring_head_word.kind != KIND_NONE && ring_head_word.source != SRC_RESERVED);

  a_head_idle_zero :
  assert property (@(posedge clk) disable iff (checks_off)
    !ring_head_word.valid |-> ring_head_word == '0);

  a_head_header_closed :
  assert property (@(posedge clk) disable iff (checks_off)
    ring_head_word.valid && ring_head_word.kind == KIND_HEADER |-> !head_open_q);

  a_head_body_open :
  assert property (@(posedge clk) disable iff (checks_off)
    ring_head_word.valid && ring_head_word.kind != KIND_HEADER |->
    head_open_q && ring_head_word.source == head_source_q);

  // fixed hop latency, nothing lost or duplicated
  a_ring_latency :
  assert property (@(posedge clk) disable iff (checks_off)
    ring_settled |->
    ring_tail_word.valid == tail_expected.valid &&
    ring_tail_word.kind == tail_expected.kind &&
    ring_tail_word.source == tail_expected.source &&
    ring_tail_word.trailer_ok == tail_expected.trailer_ok);

  a_ring_header_kept :
  assert property (@(posedge clk) disable iff (checks_off)
    ring_settled && tail_expected.valid && tail_expected.kind == KIND_HEADER |->
    ring_tail_word.data == tail_expected.data);

  // egress output only from returned packets
  a_tp_out_returned :
  assert property (@(posedge clk) disable iff (checks_off)
    output_settled && tp_out_valid |-> output_to_tp);

  a_tp_out_complete :
  assert property (@(posedge clk) disable iff (checks_off)
    output_settled && output_to_tp |-> tp_out_valid);

  a_tp_out_header :
  assert property (@(posedge clk) disable iff (checks_off)
    output_settled && output_to_tp && output_expected.kind == KIND_HEADER |->
    tp_out_data == output_expected.data);

  a_axis_out_returned :
  assert property (@(posedge clk) disable iff (checks_off)
    output_settled && egress_axis_valid |-> output_to_axis);

  a_axis_out_complete :
  assert property (@(posedge clk) disable iff (checks_off)
    output_settled && output_to_axis |-> egress_axis_valid);

  c_returned_header :
  cover property (@(posedge clk) disable iff (checks_off)
    output_settled && tp_out_valid && output_expected.kind == KIND_HEADER);

  c_dropped_at_tail :
  cover property (@(posedge clk) disable iff (checks_off)
    ring_settled && ring_tail_word.valid && !tail_expected.returned);

  // first edges at which the ingress and the register block sample after a core reset
  c_tp_word_first_cycle :
  cover property (@(posedge clk) disable iff (checks_off) $rose(ingress_rst_n) && tp_in_valid);

  c_axis_transfer_first_cycle :
  cover property (@(posedge clk) disable iff (checks_off) $rose(
      ingress_rst_n
  ) && axis_in_tvalid && axis_in_tready);

  c_apb_first_cycle :
  cover property (@(posedge clk) disable iff (checks_off)
    settle_count_q == '0 && apb_psel && apb_penable && apb_pready);

  c_return_of_old_owner :
  cover property (@(posedge clk) disable iff (checks_off)
    ring_settled && ring_tail_word.valid && tail_expected.returned &&
    ingress_regs_owner != OWNER_NONE && ingress_regs_owner != owner_of_source(
      ring_tail_word.source
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_head enf_top_checker #(
    .NODE_COUNT (NODE_COUNT),
    .ENABLE_AXIS(ENABLE_AXIS)
) u_top_checker (
    .clk                    (clk),
    .rst_n                  (core_rst_n),
    .ingress_regs_owner     (ingress_regs_owner),
    .regs_ingress_lock_valid(regs_ingress_lock_valid),
    .regs_ingress_lock_owner(regs_ingress_lock_owner),
    .tap_ingress_valid      (tap_ingress_word.valid),
    .ingress_tap_ready      (ingress_tap_ready),
    .tap_ingress_abort      (tap_ingress_abort),
    .axis_ingress_valid     (axis_ingress_word.valid),
    .ingress_axis_ready     (ingress_axis_ready),
    .ring_head_word         (ingress_ring_word),
    .ring_tail_word         (ring_egress_word),
    .tp_out_valid           (tp_out_valid),
    .tp_out_data            (tp_out_data),
    .egress_axis_valid      (egress_axis_word.valid),
    .axis_egress_ready      (axis_egress_ready),
    .axis_out_tvalid        (axis_out_tvalid),
    .axis_out_tready        (axis_out_tready),
    .axis_ingress_credit    (axis_ingress_credit),
    .ingress_credit_spend   (u_ingress.frame_owner_spend),
    .ingress_credit_spend_q (u_ingress.u_owner.credit_spend_q),
    .ingress_credit_count_q (u_ingress.u_owner.credit_count_q),
    .ingress_rst_n          (ingress_rst_n),
    .tp_in_valid            (tp_in_valid),
    .axis_in_tvalid         (axis_in_tvalid),
    .axis_in_tready         (axis_in_tready),
    .apb_psel               (apb_psel),
    .apb_penable            (apb_penable),
    .apb_pready             (apb_pready)
);

module enf_egress_checker
  import enf_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input enf_ring_word_t                 ring_egress_word,
    input logic                           tp_out_valid,
    input logic           [WordWidth-1:0] tp_out_data,
    input enf_port_word_t                 egress_axis_word,
    input logic                           axis_egress_ready
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned Latency = 2;

  logic                           reset_seen;
  logic                           checks_off;
  logic           [          1:0] settle_count_q;
  logic                           settled;

  // only the return flag of the header is read here
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                    model_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           model_packet_return_q;
  logic                           model_word_return;
  enf_ring_word_t                 model_word_c1;
  enf_ring_word_t                 model_word_c2;
  logic                           model_return_c1;
  logic                           model_return_c2;
  logic           [WordWidth-1:0] model_crc_q;
  logic           [WordWidth-1:0] model_trailer_data;
  logic                           model_to_axis;
  logic                           model_header_c2;
  logic                           model_trailer_c2;

  logic                           tp_frame_open_q;
  logic                           axis_frame_open_q;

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
    end else if (settle_count_q != 2'(Latency)) begin
      settle_count_q <= settle_count_q + 2'd1;
    end
  end

  assign settled = (settle_count_q == 2'(Latency));

  // reference return filter
  assign model_header = enf_header_t'(ring_egress_word.data);

  always_comb begin
    model_word_return = 1'b0;
    if (ring_egress_word.valid) begin
      if (ring_egress_word.kind == KIND_HEADER) begin
        model_word_return = model_header.ret;
      end else if (ring_egress_word.kind != KIND_NONE) begin
        model_word_return = model_packet_return_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_packet_return_q <= 1'b0;
    end else if (ring_egress_word.valid && ring_egress_word.kind == KIND_HEADER) begin
      model_packet_return_q <= model_header.ret;
    end else if (ring_egress_word.valid && ring_egress_word.kind == KIND_TRAILER) begin
      model_packet_return_q <= 1'b0;
    end
  end

  // reference pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_word_c1   <= '0;
      model_word_c2   <= '0;
      model_return_c1 <= 1'b0;
      model_return_c2 <= 1'b0;
    end else begin
      model_word_c1   <= ring_egress_word;
      model_word_c2   <= model_word_c1;
      model_return_c1 <= model_word_return;
      model_return_c2 <= model_return_c1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_crc_q <= CrcInit;
    end else if (model_return_c1 && model_word_c1.kind == KIND_HEADER) begin
      model_crc_q <= crc32_word(CrcInit, model_word_c1.data);
    end else if (model_return_c1 && model_word_c1.kind == KIND_PAYLOAD) begin
      model_crc_q <= crc32_word(model_crc_q, model_word_c1.data);
    end
  end

  assign model_header_c2 = model_return_c2 && model_word_c2.kind == KIND_HEADER;
  assign model_trailer_c2 = model_return_c2 && model_word_c2.kind == KIND_TRAILER;
  assign model_trailer_data = model_word_c2.trailer_ok ? ~model_crc_q : model_crc_q;
  assign model_to_axis = model_word_c2.source == SRC_AXIS;

  // output framing per port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_frame_open_q   <= 1'b0;
      axis_frame_open_q <= 1'b0;
    end else begin
      if (tp_out_valid && model_header_c2) begin
        tp_frame_open_q <= 1'b1;
      end else if (tp_out_valid && model_trailer_c2) begin
        tp_frame_open_q <= 1'b0;
      end
      if (egress_axis_word.valid && model_header_c2) begin
        axis_frame_open_q <= 1'b1;
      end else if (egress_axis_word.valid && egress_axis_word.last) begin
        axis_frame_open_q <= 1'b0;
      end
    end
  end

  // ring words at the tail
  a_ring_word_kind :
  assert property (@(posedge clk) disable iff (checks_off)
    ring_egress_word.valid |-> ring_egress_word.kind != KIND_NONE);

  a_ring_word_source :
  assert property (@(posedge clk) disable iff (checks_off)
    ring_egress_word.valid |-> ring_egress_word.source != SRC_RESERVED);

  // reset and idle
  // sampled one edge later, so the flops have seen the reset even if it was low from time zero
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tp_out_valid && !egress_axis_word.valid);

  a_quiet_after_release :
  assert property (@(posedge clk) disable iff (checks_off)
    !settled |-> !tp_out_valid && !egress_axis_word.valid);

  a_tp_idle_zero :
  assert property (@(posedge clk) disable iff (checks_off) !tp_out_valid |-> tp_out_data == '0);

  a_axis_idle_zero :
  assert property (@(posedge clk) disable iff (checks_off)
    !egress_axis_word.valid |-> !egress_axis_word.last && egress_axis_word.data == '0);

  // fixed latency, nothing created or lost
  a_returned_to_tp :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && model_return_c2 && !model_to_axis |-> tp_out_valid && !egress_axis_word.valid);

  a_returned_to_axis :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && model_return_c2 && model_to_axis |-> egress_axis_word.valid && !tp_out_valid);

  a_dropped_silent :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && model_word_c2.valid && !model_return_c2 |->
    !tp_out_valid && !egress_axis_word.valid);

  a_idle_silent :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && !model_word_c2.valid |-> !tp_out_valid && !egress_axis_word.valid);

  // data and trailer
  a_tp_data :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && tp_out_valid && !model_trailer_c2 |-> tp_out_data == model_word_c2.data);

  a_tp_trailer :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && tp_out_valid && model_trailer_c2 |-> tp_out_data == model_trailer_data);

  a_axis_data :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && egress_axis_word.valid && !model_trailer_c2 |->
    egress_axis_word.data == model_word_c2.data);

  a_axis_trailer :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && egress_axis_word.valid && model_trailer_c2 |->
    egress_axis_word.data == model_trailer_data);

  a_axis_last :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && egress_axis_word.valid |-> egress_axis_word.last == model_trailer_c2);

  // routing by source
  a_tp_never_axis :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && tp_out_valid |->
    !model_to_axis);

  a_axis_only_axis :
  assert property (@(posedge clk) disable iff (checks_off)
    settled && egress_axis_word.valid |-> model_to_axis);

  // output framing
  a_tp_header_opens :
  assert property (@(posedge clk) disable iff (checks_off)
    tp_out_valid && model_header_c2 |-> !tp_frame_open_q);

  a_tp_body_inside :
  assert property (@(posedge clk) disable iff (checks_off)
    tp_out_valid && !model_header_c2 |-> tp_frame_open_q);

  a_axis_header_opens :
  assert property (@(posedge clk) disable iff (checks_off)
    egress_axis_word.valid && model_header_c2 |-> !axis_frame_open_q);

  a_axis_body_inside :
  assert property (@(posedge clk) disable iff (checks_off)
    egress_axis_word.valid && !model_header_c2 |-> axis_frame_open_q);

  // the credit loop at the ingress keeps the fifo from filling
  a_axis_never_waits :
  assert property (@(posedge clk) disable iff (checks_off)
    egress_axis_word.valid |-> axis_egress_ready);

  c_tp_good_trailer :
  cover property (@(posedge clk) disable iff (checks_off)
    tp_out_valid && model_trailer_c2 && model_word_c2.trailer_ok);

  c_tp_bad_trailer :
  cover property (@(posedge clk) disable iff (checks_off)
    tp_out_valid && model_trailer_c2 && !model_word_c2.trailer_ok);

  c_axis_last :
  cover property (@(posedge clk) disable iff (checks_off)
    egress_axis_word.valid && egress_axis_word.last);

  c_dropped_word :
  cover property (@(posedge clk) disable iff (checks_off)
    settled && model_word_c2.valid && !model_return_c2);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_egress enf_egress_checker u_egress_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ring_egress_word (ring_egress_word),
    .tp_out_valid     (tp_out_valid),
    .tp_out_data      (tp_out_data),
    .egress_axis_word (egress_axis_word),
    .axis_egress_ready(axis_egress_ready)
);

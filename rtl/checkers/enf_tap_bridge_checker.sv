module enf_tap_bridge_checker
  import enf_pkg::*;
  import enf_tap_pkg::*;
(
    input logic                                   tck,
    input logic                                   tck_rst_n,
    input logic                                   write_rst_n,
    input logic                                   clk,
    input logic                                   rst_n,
    input logic           [          IrWidth-1:0] ctrl_data_instruction,
    input logic                                   ctrl_logic_reset_q,
    input logic                                   ctrl_data_update,
    input logic                                   data_fifo_push_q,
    input logic                                   fifo_data_ready,
    input logic           [TapFifoCountWidth-1:0] fifo_data_count,
    input enf_port_word_t                         tap_ingress_word,
    input logic                                   ingress_tap_ready,
    input logic                                   tap_ingress_abort,
    input logic                                   core_tck_reset,
    input logic                                   drain
);

  logic tck_reset_seen;
  logic core_reset_seen;
  logic core_reset_only_q;

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  enf_first_reset_monitor u_tck_reset_monitor (
      .clk       (tck),
      .rst_n     (tck_rst_n),
      .reset_seen(tck_reset_seen)
  );

  enf_first_reset_monitor u_core_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(core_reset_seen)
  );

  // tck side
  a_bypass_in_reset :
  assert property (@(posedge tck) disable iff (!tck_rst_n || !tck_reset_seen)
    ctrl_logic_reset_q && $past(
      ctrl_logic_reset_q
  ) |-> ctrl_data_instruction == InstrBypass);

  a_push_only_packet :
  assert property (@(posedge tck) disable iff (!tck_rst_n || !tck_reset_seen)
    data_fifo_push_q |-> ctrl_data_instruction == InstrPacket);

  a_push_in_update :
  assert property (@(posedge tck) disable iff (!tck_rst_n || !tck_reset_seen)
    data_fifo_push_q == (ctrl_data_update && ctrl_data_instruction == InstrPacket) ||
    !write_rst_n || $past(
      !write_rst_n
  ));

  // a pushed word is lost only to a full fifo or to a core reset
  a_push_lost_when_full :
  assert property (@(posedge tck) disable iff (!tck_rst_n || !tck_reset_seen)
    data_fifo_push_q && !fifo_data_ready && write_rst_n |->
    32'(fifo_data_count) == TapFifoDepth || $past(
      !write_rst_n
  ));

  a_write_closed_in_core_reset :
  assert property (@(posedge tck) disable iff (!tck_reset_seen) !write_rst_n |-> !fifo_data_ready);

  // core side
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!core_reset_seen)
    !rst_n |-> tap_ingress_word == '0 && !tap_ingress_abort);

  a_idle_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !core_reset_seen)
    !tap_ingress_word.valid |-> tap_ingress_word == '0);

  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !core_reset_seen)
    tap_ingress_word.valid && !ingress_tap_ready |=>
    drain || (tap_ingress_word.valid && $stable(
      tap_ingress_word
  )));

  a_no_word_in_tck_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !core_reset_seen)
    core_tck_reset |-> !tap_ingress_word.valid);

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !core_reset_seen)
    tap_ingress_abort |=> !tap_ingress_abort);

  a_abort_on_tck_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !core_reset_seen)
    tap_ingress_abort |-> core_tck_reset && !$past(
      core_tck_reset
  ));

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n || !core_reset_seen) tap_ingress_abort);

  c_word_waits :
  cover property (@(posedge clk) disable iff (!rst_n || !core_reset_seen)
    tap_ingress_word.valid && !ingress_tap_ready);

  // a core reset seen at tck while the tap stays out of reset
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      core_reset_only_q <= 1'b0;
    end else if (!write_rst_n) begin
      core_reset_only_q <= 1'b1;
    end else if (data_fifo_push_q && fifo_data_ready) begin
      core_reset_only_q <= 1'b0;
    end
  end

  c_word_after_core_reset :
  cover property (@(posedge tck) disable iff (!tck_rst_n || !tck_reset_seen)
    data_fifo_push_q && fifo_data_ready && write_rst_n && core_reset_only_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_tap_bridge enf_tap_bridge_checker u_enf_tap_bridge_checker (
    .tck                  (tck),
    .tck_rst_n            (tck_rst_n),
    .write_rst_n          (write_rst_n),
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_data_instruction(ctrl_data_instruction),
    .ctrl_logic_reset_q   (ctrl_logic_reset_q),
    .ctrl_data_update     (ctrl_data_strobe.update),
    .data_fifo_push_q     (data_fifo_push_q),
    .fifo_data_ready      (fifo_data_ready),
    .fifo_data_count      (fifo_data_count),
    .tap_ingress_word     (tap_ingress_word),
    .ingress_tap_ready    (ingress_tap_ready),
    .tap_ingress_abort    (tap_ingress_abort),
    .core_tck_reset       (core_tck_reset),
    .drain                (drain)
);

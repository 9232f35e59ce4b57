module enf_ctrl_stop_checker
  import enf_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic           [NodeIdWidth-1:0] node_id,
    input enf_ctrl_word_t                   ctrl_in_word,
    input enf_ctrl_word_t                   ctrl_out_word,
    input enf_ctrl_word_t                   stop_regs_access,
    input logic           [  WordWidth-1:0] regs_stop_data,
    input logic                             regs_stop_error
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  logic                           running_q;
  enf_ctrl_word_t                 previous_in_q;
  logic                           previous_hit_q;
  logic           [WordWidth-1:0] previous_data_q;
  logic                           previous_error_q;
  logic                           in_hit;

  assign in_hit = ctrl_in_word.valid &&
      (ctrl_in_word.node == node_id || ctrl_in_word.op == CTRL_RING_BCAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q        <= 1'b0;
      previous_in_q    <= '0;
      previous_hit_q   <= 1'b0;
      previous_data_q  <= '0;
      previous_error_q <= 1'b0;
    end else begin
      running_q        <= 1'b1;
      previous_in_q    <= ctrl_in_word;
      previous_hit_q   <= in_hit;
      previous_data_q  <= regs_stop_data;
      previous_error_q <= regs_stop_error;
    end
  end

  // the registers see the passing word in the cycle it arrives
  a_access_at_hit :
  assert property (stop_regs_access.valid == in_hit && stop_regs_access[$bits(
      enf_ctrl_word_t
  )-2:0] == ctrl_in_word[$bits(
      enf_ctrl_word_t
  )-2:0]);

  // one word out for every word in, one cycle later
  a_word_kept :
  assert property (running_q |-> ctrl_out_word.valid == previous_in_q.valid);

  a_fields_kept :
  assert property (running_q && previous_in_q.valid |->
      ctrl_out_word.requester == previous_in_q.requester &&
      ctrl_out_word.op == previous_in_q.op && ctrl_out_word.node == previous_in_q.node &&
      ctrl_out_word.addr == previous_in_q.addr);

  // response only at the addressed node or on a broadcast
  a_response_at_hit :
  assert property (running_q && ctrl_out_word.response && !previous_in_q.response |-> previous_hit_q);

  a_hit_responds :
  assert property (running_q && previous_hit_q |-> ctrl_out_word.response);

  a_response_kept :
  assert property (running_q && previous_in_q.valid && previous_in_q.response |-> ctrl_out_word.response);

  a_error_kept :
  assert property (running_q && previous_in_q.valid && previous_in_q.error |-> ctrl_out_word.error);

  a_error_at_hit :
  assert property (running_q && ctrl_out_word.error && !previous_in_q.error |-> previous_hit_q);

  // data changes only for a read of this node
  a_data_kept :
  assert property (running_q && !(previous_hit_q && previous_in_q.op == CTRL_RING_READ) |->
      ctrl_out_word.data == previous_in_q.data);

  a_read_data :
  assert property (running_q && previous_hit_q && previous_in_q.op == CTRL_RING_READ |->
      ctrl_out_word.data == previous_data_q);

  a_error_joined :
  assert property (running_q && previous_hit_q && previous_error_q |-> ctrl_out_word.error);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_ctrl_stop enf_ctrl_stop_checker u_enf_ctrl_stop_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .node_id         (node_id),
    .ctrl_in_word    (ctrl_in_word),
    .ctrl_out_word   (ctrl_out_word),
    .stop_regs_access(stop_regs_access),
    .regs_stop_data  (regs_stop_data),
    .regs_stop_error (regs_stop_error)
);

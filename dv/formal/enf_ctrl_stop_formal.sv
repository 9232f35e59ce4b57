module enf_ctrl_stop_formal
  import enf_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [NodeIdWidth-1:0] node_id,

    input enf_ctrl_word_t                 ctrl_in_word,
    input logic           [WordWidth-1:0] regs_stop_data,
    input logic                           regs_stop_error
);

  enf_ctrl_word_t                   ctrl_out_word;
  enf_ctrl_word_t                   stop_regs_access;

  logic                             reset_seen;
  logic                             checking;
  logic                             running_q;
  logic           [NodeIdWidth-1:0] node_id_q;
  logic                             in_hit;
  enf_ctrl_word_t                   previous_in_q;
  logic                             previous_hit_q;
  logic           [  WordWidth-1:0] previous_data_q;
  logic                             previous_error_q;

  enf_ctrl_stop u_stop (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (node_id),
      .ctrl_in_word    (ctrl_in_word),
      .ctrl_out_word   (ctrl_out_word),
      .stop_regs_access(stop_regs_access),
      .regs_stop_data  (regs_stop_data),
      .regs_stop_error (regs_stop_error)
  );

  // the trace starts in reset
  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  always_ff @(posedge clk) begin
    node_id_q <= node_id;
  end

  // the node number is wired
  always_comb begin
    assume (reset_seen || !rst_n);
    if (reset_seen) begin
      assume (node_id == node_id_q);
    end
  end

  assign checking = rst_n && reset_seen;

  // reference of the previous input word and of the register answer to it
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

  // properties
  always_comb begin
    if (checking) begin
      f_access_at_hit :
      assert (stop_regs_access.valid == in_hit && stop_regs_access[$bits(
          enf_ctrl_word_t
      )-2:0] == ctrl_in_word[$bits(
          enf_ctrl_word_t
      )-2:0]);
    end
    if (checking && running_q) begin
      f_word_kept : assert (ctrl_out_word.valid == previous_in_q.valid);
      f_fields_kept :
      assert (!previous_in_q.valid || (ctrl_out_word.requester == previous_in_q.requester &&
          ctrl_out_word.op == previous_in_q.op && ctrl_out_word.node == previous_in_q.node &&
          ctrl_out_word.addr == previous_in_q.addr));
      f_response_at_hit :
      assert (!ctrl_out_word.response || previous_in_q.response || previous_hit_q);
      f_hit_responds : assert (!previous_hit_q || ctrl_out_word.response);
      f_response_kept :
      assert (!(previous_in_q.valid && previous_in_q.response) || ctrl_out_word.response);
      f_error_kept : assert (!(previous_in_q.valid && previous_in_q.error) || ctrl_out_word.error);
      f_error_at_hit : assert (!ctrl_out_word.error || previous_in_q.error || previous_hit_q);
      f_data_kept :
      assert ((previous_hit_q && previous_in_q.op == CTRL_RING_READ) ||
          ctrl_out_word.data == previous_in_q.data);
      f_read_data :
      assert (!(previous_hit_q && previous_in_q.op == CTRL_RING_READ) ||
          ctrl_out_word.data == previous_data_q);
      f_error_joined : assert (!(previous_hit_q && previous_error_q) || ctrl_out_word.error);
    end
  end

  // reachability
  always_comb begin
    if (checking && running_q) begin
      c_broadcast_error :
      cover (previous_hit_q && previous_in_q.op == CTRL_RING_BCAST && previous_in_q.node != node_id
          && ctrl_out_word.error && !previous_in_q.error);
      c_read : cover (previous_hit_q && previous_in_q.op == CTRL_RING_READ);
    end
  end

endmodule

module enf_ctrl_stop
  import enf_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [NodeIdWidth-1:0] node_id,

    // control ring
    input  enf_ctrl_word_t ctrl_in_word,
    output enf_ctrl_word_t ctrl_out_word,

    // access of this node, answered in the same cycle
    output enf_ctrl_word_t                 stop_regs_access,
    input  logic           [WordWidth-1:0] regs_stop_data,
    input  logic                           regs_stop_error
);

  logic           node_match;
  logic           access_hit;
  logic           access_read;
  enf_ctrl_word_t hop_d;

  // the node field is ignored by a broadcast
  assign node_match  = ctrl_in_word.node == node_id;
  assign access_hit  = ctrl_in_word.valid && (node_match || ctrl_in_word.op == CTRL_RING_BCAST);
  assign access_read = access_hit && ctrl_in_word.op == CTRL_RING_READ;

  always_comb begin
    stop_regs_access       = ctrl_in_word;
    stop_regs_access.valid = access_hit;
  end

  // response, error and read data join the passing word
  always_comb begin
    hop_d = ctrl_in_word;
    if (access_hit) begin
      hop_d.response = 1'b1;
      hop_d.error    = ctrl_in_word.error || regs_stop_error;
    end
    if (access_read) begin
      hop_d.data = regs_stop_data;
    end
  end

  // hop register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_out_word <= '0;
    end else begin
      ctrl_out_word <= hop_d;
    end
  end

endmodule

interface enf_tb_if
  import enf_pkg::*;
(
    input logic clk
);

  int unsigned                    node_count;

  logic                           rst_n;
  logic                           trst_n;

  logic                           tp_in_valid;
  logic        [   WordWidth-1:0] tp_in_data;
  logic                           tp_out_valid;
  logic        [   WordWidth-1:0] tp_out_data;

  logic                           axis_out_tvalid;
  logic                           irq;

  logic        [MaxNodeCount-1:0] node_power_on;
  logic        [MaxNodeCount-1:0] node_enable;
  bit                             node_enable_forced;

endinterface

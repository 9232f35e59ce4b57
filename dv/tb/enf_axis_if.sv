interface enf_axis_if
  import enf_pkg::*;
(
    input logic clk
);

  logic                 rst_n;

  logic                 in_tvalid;
  logic                 in_tready;
  logic [WordWidth-1:0] in_tdata;
  logic                 in_tlast;

  logic                 out_tvalid;
  logic                 out_tready;
  logic [WordWidth-1:0] out_tdata;
  logic                 out_tlast;

endinterface

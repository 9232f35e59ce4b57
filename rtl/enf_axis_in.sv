module enf_axis_in
  import enf_pkg::*;
#(
    parameter bit ENABLE_AXIS = 1'b1
) (
    // clock and reset for the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rst_released,

    input  logic                 axis_in_tvalid,
    output logic                 axis_in_tready,
    input  logic [WordWidth-1:0] axis_in_tdata,
    input  logic                 axis_in_tlast,

    output enf_port_word_t axis_ingress_word,
    input  logic           ingress_axis_ready
);

  // the ingress port register is the input stage, so a transfer here is the transfer into the
  // ingress and tready may follow tvalid within the cycle
  always_comb begin
    axis_ingress_word = '0;
    axis_in_tready    = 1'b0;
    if (ENABLE_AXIS) begin
      axis_ingress_word.valid = axis_in_tvalid;
      axis_ingress_word.last  = axis_in_tlast;
      axis_ingress_word.data  = axis_in_tdata;
      axis_in_tready          = rst_released && ingress_axis_ready;
    end
  end

endmodule

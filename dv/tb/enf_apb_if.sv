interface enf_apb_if
  import enf_pkg::*;
(
    input logic clk
);

  logic                    rst_n;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [   WordWidth-1:0] pwdata;
  logic [             3:0] pstrb;
  logic [             2:0] pprot;
  logic [   WordWidth-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

endinterface

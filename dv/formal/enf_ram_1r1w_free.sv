// stands in for enf_ram_1r1w in the fuse-load proof only. Its read data is a free value in every
// cycle, which covers any content of the analyze record buffer without its 8,192 bits of state.
module enf_ram_1r1w #(
    parameter  int unsigned DEPTH     = 32,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data,

    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule

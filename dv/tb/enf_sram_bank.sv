module enf_sram_bank
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input  logic                                                               clk,
    input  enf_mem_req_t    [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_req,
    input  enf_repair_reg_t [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_repair,
    output logic            [NODE_COUNT-1:0][MemPerNode-1:0][MemDataWidth-1:0] mem_rdata,
    output enf_mem_desc_t   [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_desc
);

  enf_sram_model #(
      .NODE_COUNT(NODE_COUNT)
  ) u_sram (
      .clk       (clk),
      .mem_req   (mem_req),
      .mem_repair(mem_repair),
      .mem_rdata (mem_rdata),
      .mem_desc  (mem_desc)
  );

endmodule

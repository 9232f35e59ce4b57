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

  for (genvar node = 0; node < NODE_COUNT; node++) begin : g_node
    for (genvar memory = 0; memory < MemPerNode; memory++) begin : g_memory
      enf_sram_model #(
          .NODE  (node),
          .MEMORY(memory)
      ) u_sram (
          .clk       (clk),
          .mem_req   (mem_req[node][memory]),
          .mem_repair(mem_repair[node][memory]),
          .mem_rdata (mem_rdata[node][memory]),
          .mem_desc  (mem_desc[node][memory])
      );
    end
  end

endmodule

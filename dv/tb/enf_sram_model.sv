// Addresses widen to int for the memory array on purpose.
// verilator lint_off WIDTHEXPAND
module enf_sram_model
  import enf_pkg::*;
  import enf_dv_pkg::*;
  import enf_tb_pkg::*;
#(
    parameter int unsigned NODE   = 0,
    parameter int unsigned MEMORY = 0
) (
    input  logic                               clk,
    input  enf_mem_req_t                       mem_req,
    input  enf_repair_reg_t                    mem_repair,
    output logic            [MemDataWidth-1:0] mem_rdata,
    output enf_mem_desc_t                      mem_desc
);

  enf_sram_array array = new();
  int unsigned   generation = '1;
  int unsigned   desc_generation = '1;

  initial mem_desc = '0;

  // the first edge is not checked, because a partition reset that starts low takes effect only
  // at that edge, so the requests still hold their random initial values there
  function automatic void protocol_error(input string text);
    if (cycle_count == 0) return;
    check(1'b0, $sformatf("sram node %0d memory %0d: %s", NODE, MEMORY, text));
  endfunction

  function automatic logic [MemDataWidth-1:0] width_mask();
    return array.width >= MemDataWidth ? '1 : (MemDataWidth'(1) << array.width) - 1;
  endfunction

  always @(posedge clk) begin
    // test setup
    if (sram_setup.generation != generation) begin
      generation = sram_setup.generation;
      if (sram_setup.desc_generation != desc_generation) begin
        desc_generation = sram_setup.desc_generation;
        if (sram_setup.desc_of(NODE, MEMORY) != array.desc || !array.valid) begin
          array.configure(sram_setup.desc_of(NODE, MEMORY));
        end
        mem_desc <= sram_setup.desc_of(NODE, MEMORY);
      end
      sram_setup.faults_of(NODE, MEMORY, array.faults);
    end

    // requests; a read returns the old word when a write of the same edge meets it
    if (!array.valid) begin
      if (mem_req.rd_en === 1'b1 || mem_req.wr_en === 1'b1)
        protocol_error("access to an absent memory");
      mem_rdata <= '0;
    end else begin
      if (!array.desc.two_port && mem_req.rd_en === 1'b1 && mem_req.wr_en === 1'b1) begin
        protocol_error("read and write in one cycle on a single-port memory");
      end else if (mem_req.rd_en === 1'b1 && mem_req.wr_en === 1'b1) begin
        protocol_error("read and write in one cycle, which the engine never issues");
      end

      // operations of the cycle that ends at this edge, past the random state of the first edge
      if (cycle_count != 0 && mem_req.wr_en === 1'b1) begin
        sram_trace.operation(NODE, MEMORY, longint'(cycle_count), 1'b1, mem_req.wr_addr,
                             mem_req.wr_data);
      end else if (cycle_count != 0 && mem_req.rd_en === 1'b1) begin
        sram_trace.operation(NODE, MEMORY, longint'(cycle_count), 1'b0, mem_req.rd_addr, '0);
      end
      if (mem_req.rd_en === 1'b1) begin
        if (mem_req.rd_addr >= array.words)
          protocol_error($sformatf("read of address %0d", mem_req.rd_addr));
        mem_rdata <= array.read(mem_req.rd_addr, mem_repair);
      end else begin
        // no read in this cycle: the data is undefined, so it is driven at random
        mem_rdata <= $urandom() & width_mask();
      end
      if (mem_req.wr_en === 1'b1) begin
        if (mem_req.wr_addr >= array.words)
          protocol_error($sformatf("write of address %0d", mem_req.wr_addr));
        if ((mem_req.wr_data & ~width_mask()) != '0)
          protocol_error("write data above the data width");
        array.write(mem_req.wr_addr, mem_req.wr_data, mem_repair);
      end
    end
  end

endmodule

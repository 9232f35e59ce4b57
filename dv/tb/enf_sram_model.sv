// Addresses widen to int for the memory array on purpose.
// verilator lint_off WIDTHEXPAND
module enf_sram_model
  import enf_pkg::*;
  import enf_dv_pkg::*;
  import enf_tb_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input  logic                                                               clk,
    input  enf_mem_req_t    [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_req,
    input  enf_repair_reg_t [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_repair,
    output logic            [NODE_COUNT-1:0][MemPerNode-1:0][MemDataWidth-1:0] mem_rdata,
    output enf_mem_desc_t   [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_desc
);

  // every memory is kept in arrays and served by one loop, because verilator writes the code of
  // each instance of a module apart and the bank holds up to 2,048 memories.
  enf_sram_array array[NODE_COUNT][MemPerNode];
  int unsigned generation[NODE_COUNT][MemPerNode] = '{default: '{default: '1}};
  int unsigned desc_generation[NODE_COUNT][MemPerNode] = '{default: '{default: '1}};

  initial mem_desc = '0;

  // the first edge is not checked, because a partition reset that starts low takes effect only
  // at that edge, so the requests still hold their random initial values there
  function automatic void protocol_error(input int unsigned node, input int unsigned memory,
                                         input string text);
    if (cycle_count == 0) return;
    check(1'b0, $sformatf("sram node %0d memory %0d: %s", node, memory, text));
  endfunction

  function automatic logic [MemDataWidth-1:0] width_mask(input enf_sram_array memory_array);
    return memory_array.width >= MemDataWidth ? '1 : (MemDataWidth'(1) << memory_array.width) - 1;
  endfunction

  always @(posedge clk) begin
    logic            [NODE_COUNT-1:0][MemPerNode-1:0][MemDataWidth-1:0] rdata;
    enf_mem_desc_t   [NODE_COUNT-1:0][MemPerNode-1:0]                   desc;
    enf_mem_req_t    [NODE_COUNT-1:0][MemPerNode-1:0]                   requests;
    enf_repair_reg_t [NODE_COUNT-1:0][MemPerNode-1:0]                   repairs;
    enf_mem_req_t                                                       request;
    enf_repair_reg_t                                                    repair;
    enf_sram_array                                                      memory_array;

    // the ports are copied once, because verilator would build each of them again at every index
    requests = mem_req;
    repairs = mem_repair;
    desc = mem_desc;
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
        if (array[node][memory] == null) array[node][memory] = new();
        memory_array = array[node][memory];
        request = requests[node][memory];
        repair = repairs[node][memory];

        // test setup
        if (sram_setup.generation != generation[node][memory]) begin
          generation[node][memory] = sram_setup.generation;
          if (sram_setup.desc_generation != desc_generation[node][memory]) begin
            desc_generation[node][memory] = sram_setup.desc_generation;
            if (sram_setup.desc_of(node, memory) != memory_array.desc || !memory_array.valid) begin
              memory_array.configure(sram_setup.desc_of(node, memory));
            end
            desc[node][memory] = sram_setup.desc_of(node, memory);
          end
          sram_setup.faults_of(node, memory, memory_array.faults);
        end

        // requests; a read returns the old word when a write of the same edge meets it
        if (!memory_array.valid) begin
          if (request.rd_en === 1'b1 || request.wr_en === 1'b1)
            protocol_error(node, memory, "access to an absent memory");
          rdata[node][memory] = '0;
        end else begin
          if (!memory_array.desc.two_port && request.rd_en === 1'b1 && request.wr_en === 1'b1) begin
            protocol_error(node, memory, "read and write in one cycle on a single-port memory");
          end else if (request.rd_en === 1'b1 && request.wr_en === 1'b1) begin
            protocol_error(node, memory,
                           "read and write in one cycle, which the engine never issues");
          end

          // operations of the cycle that ends at this edge, past the random state of the first edge
          if (cycle_count != 0 && request.wr_en === 1'b1) begin
            sram_trace.operation(node, memory, longint'(cycle_count), 1'b1, request.wr_addr,
                                 request.wr_data);
          end else if (cycle_count != 0 && request.rd_en === 1'b1) begin
            sram_trace.operation(node, memory, longint'(cycle_count), 1'b0, request.rd_addr, '0);
          end
          if (request.rd_en === 1'b1) begin
            if (request.rd_addr >= memory_array.words)
              protocol_error(node, memory, $sformatf("read of address %0d", request.rd_addr));
            rdata[node][memory] = memory_array.read(request.rd_addr, repair);
          end else begin
            // no read in this cycle: the data is undefined, so it is driven at random
            rdata[node][memory] = $urandom() & width_mask(memory_array);
          end
          if (request.wr_en === 1'b1) begin
            if (request.wr_addr >= memory_array.words)
              protocol_error(node, memory, $sformatf("write of address %0d", request.wr_addr));
            if ((request.wr_data & ~width_mask(memory_array)) != '0)
              protocol_error(node, memory, "write data above the data width");
            memory_array.write(request.wr_addr, request.wr_data, repair);
          end
        end
      end
    end
    mem_rdata <= rdata;
    mem_desc  <= desc;
  end

endmodule

module enf_chain_buffer
  import enf_pkg::*;
  import enf_chain_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input  logic                                  clk,
    input  logic [NODE_COUNT-1:0][ChainCount-1:0] scan_si,
    input  logic [NODE_COUNT-1:0]                 scan_en,
    input  logic [NODE_COUNT-1:0]                 cg_en,
    output logic [NODE_COUNT-1:0][ChainCount-1:0] scan_so
);

  timeunit 1ps; timeprecision 1ps;

  // one slot per chain position across all chains of a node, indexed from the scan output end.
  // Every node is served by one loop, because verilator writes the code of each instance apart.
  logic [ChainCount-1:0] slots[NODE_COUNT][];
  int length[NODE_COUNT];
  int head[NODE_COUNT];
  int generation[NODE_COUNT] = '{default: -1};

  function automatic logic [ChainCount-1:0] salt(input int position);
    return {32'(position) * 32'h9E37_79B9, 32'(position) ^ 32'h5A5A_0F0F};
  endfunction

  function automatic void restart(input int node);
    length[node] = (chain_length[node] > 0) ? chain_length[node] : DefaultChainLength;
    slots[node]  = new[length[node]];
    foreach (slots[node][q]) slots[node][q] = '0;
    head[node] = 0;
    generation[node] = chain_generation[node];
  endfunction

  // capture: each position takes its own bits rotated by one chain, its neighbour toward the
  // scan input and a constant of its position
  function automatic void capture(input int node);
    logic [ChainCount-1:0] captured[];
    captured = new[length[node]];
    for (int q = 0; q < length[node]; q++) begin
      int here = (head[node] + q) % length[node];
      int after = (head[node] + q + 1) % length[node];
      captured[here] = {slots[node][here][ChainCount-2:0], slots[node][here][ChainCount-1]} ^
          slots[node][after] ^ salt(q);
    end
    slots[node] = captured;
  endfunction

  // the clock-gate pulse of a cycle with cg_en high ends at this edge
  always @(posedge clk) begin
    logic [NODE_COUNT-1:0][ChainCount-1:0] scan_in;
    logic [NODE_COUNT-1:0]                 shift;
    logic [NODE_COUNT-1:0]                 pulse;
    logic [NODE_COUNT-1:0][ChainCount-1:0] scan_out;

    // the ports are copied once, because verilator would build each of them again at every index
    scan_in = scan_si;
    shift   = scan_en;
    pulse   = cg_en;
    for (int node = 0; node < NODE_COUNT; node++) begin
      if (generation[node] != chain_generation[node]) restart(node);
      if (pulse[node]) begin
        if (shift[node]) begin
          slots[node][head[node]] = scan_in[node];
          head[node] = (head[node] + 1 == length[node]) ? 0 : head[node] + 1;
        end else begin
          capture(node);
        end
      end
      scan_out[node] = slots[node][head[node]];
    end
    scan_so <= scan_out;
  end

endmodule

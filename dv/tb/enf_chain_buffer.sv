module enf_chain_buffer
  import enf_pkg::*;
  import enf_chain_pkg::*;
#(
    parameter int unsigned NODE = 0
) (
    input  logic                  clk,
    input  logic [ChainCount-1:0] scan_si,
    input  logic                  scan_en,
    input  logic                  cg_en,
    output logic [ChainCount-1:0] scan_so
);

  timeunit 1ps; timeprecision 1ps;

  // one slot per chain position across all chains, indexed from the scan output end
  logic [ChainCount-1:0] slots[];
  logic [ChainCount-1:0] captured[];
  int length;
  int head;
  int generation = -1;

  function automatic logic [ChainCount-1:0] salt(input int position);
    return {32'(position) * 32'h9E37_79B9, 32'(position) ^ 32'h5A5A_0F0F};
  endfunction

  task automatic restart();
    length = (chain_length[NODE] > 0) ? chain_length[NODE] : DefaultChainLength;
    slots = new[length];
    captured = new[length];
    foreach (slots[q]) slots[q] = '0;
    head = 0;
    generation = chain_generation[NODE];
  endtask

  // capture: each position takes its own bits rotated by one chain, its neighbour toward the
  // scan input and a constant of its position
  task automatic capture();
    for (int q = 0; q < length; q++) begin
      int here = (head + q) % length;
      int after = (head + q + 1) % length;
      captured[here] = {slots[here][ChainCount-2:0], slots[here][ChainCount-1]} ^ slots[after] ^
          salt(q);
    end
    foreach (slots[q]) slots[q] = captured[q];
  endtask

  // the clock-gate pulse of a cycle with cg_en high ends at this edge
  always @(posedge clk) begin
    if (generation != chain_generation[NODE]) restart();
    if (cg_en) begin
      if (scan_en) begin
        slots[head] = scan_si;
        head = (head + 1 == length) ? 0 : head + 1;
      end else begin
        capture();
      end
    end
    scan_so <= slots[head];
  end

endmodule

module enf_chain_bank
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

  logic [NODE_COUNT-1:0][ChainCount-1:0] buffer_so;
  logic [NODE_COUNT-1:0][ChainCount-1:0] core_so;
  logic [NODE_COUNT-1:0]                 use_core;
  logic [NODE_COUNT-1:0]                 previous_scan_en;

  enf_chain_buffer #(
      .NODE_COUNT(NODE_COUNT)
  ) u_buffer (
      .clk    (clk),
      .scan_si(scan_si),
      .scan_en(scan_en),
      .cg_en  (cg_en),
      .scan_so(buffer_so)
  );

  for (genvar node = 0; node < NODE_COUNT; node++) begin : g_node
    if (has_tile_core(node, NODE_COUNT)) begin : g_tile
      enf_chain_core #(
          .NODE_COUNT(NODE_COUNT),
          .NODE(node),
          .KIND(ChainTileCore)
      ) u_core (
          .clk    (clk),
          .scan_si(scan_si[node]),
          .scan_en(scan_en[node]),
          .cg_en  (cg_en[node]),
          .scan_so(core_so[node])
      );
    end else if (has_part_core(node, NODE_COUNT)) begin : g_part
      enf_chain_core #(
          .NODE_COUNT(NODE_COUNT),
          .NODE(node),
          .KIND(ChainPartCore)
      ) u_core (
          .clk    (clk),
          .scan_si(scan_si[node]),
          .scan_en(scan_en[node]),
          .cg_en  (cg_en[node]),
          .scan_so(core_so[node])
      );
    end else begin : g_none
      assign core_so[node] = '0;
    end

    assign scan_so[node] = use_core[node] ? core_so[node] : buffer_so[node];
  end

  // the chain model is chosen between test cases, so one cycle of delay is harmless
  always @(posedge clk) begin
    logic [NODE_COUNT-1:0] use_next;
    for (int node = 0; node < NODE_COUNT; node++) use_next[node] = chain_kind[node] != ChainBuffer;
    use_core <= use_next;
  end

  // pulses and scan-enable changes, each with the cycle in which the node drove it
  always @(posedge clk) begin
    logic [NODE_COUNT-1:0][ChainCount-1:0] scan_in;
    logic [NODE_COUNT-1:0]                 shift;
    logic [NODE_COUNT-1:0]                 pulse;

    scan_in = scan_si;
    shift   = scan_en;
    pulse   = cg_en;
    if (scan_recording) begin
      for (int node = 0; node < NODE_COUNT; node++) begin
        if (pulse[node]) begin
          record(node, shift[node] ? SEEN_SHIFT : SEEN_PULSE, longint'(enf_tb_pkg::cycle_count),
                 scan_in[node], shift[node]);
        end
        if (shift[node] != previous_scan_en[node]) begin
          record(node, SEEN_ENABLE, longint'(enf_tb_pkg::cycle_count), '0, shift[node]);
        end
      end
    end
    if (level_recording) begin
      for (int node = 0; node < NODE_COUNT; node++) begin
        enf_scan_level_t level;
        level.cycle = longint'(enf_tb_pkg::cycle_count);
        level.scan_enable = shift[node];
        level.clock_enable = pulse[node];
        levels[node].push_back(level);
      end
    end
    previous_scan_en <= shift;
  end

endmodule

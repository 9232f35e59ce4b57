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

  for (genvar node = 0; node < NODE_COUNT; node++) begin : g_node
    logic [ChainCount-1:0] buffer_so;
    logic [ChainCount-1:0] core_so;
    logic                  use_core;
    logic                  previous_scan_en;

    enf_chain_buffer #(
        .NODE(node)
    ) u_buffer (
        .clk    (clk),
        .scan_si(scan_si[node]),
        .scan_en(scan_en[node]),
        .cg_en  (cg_en[node]),
        .scan_so(buffer_so)
    );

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
          .scan_so(core_so)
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
          .scan_so(core_so)
      );
    end else begin : g_none
      assign core_so = '0;
    end

    // the chain model is chosen between test cases, so one cycle of delay is harmless
    always @(posedge clk) use_core <= chain_kind[node] != ChainBuffer;
    assign scan_so[node] = use_core ? core_so : buffer_so;

    // pulses and scan-enable changes, each with the cycle in which the node drove it
    always @(posedge clk) begin
      if (scan_recording) begin
        if (cg_en[node]) begin
          record(node, scan_en[node] ? SEEN_SHIFT : SEEN_PULSE, longint'(enf_tb_pkg::cycle_count),
                 scan_si[node], scan_en[node]);
        end
        if (scan_en[node] != previous_scan_en) begin
          record(node, SEEN_ENABLE, longint'(enf_tb_pkg::cycle_count), '0, scan_en[node]);
        end
      end
      previous_scan_en <= scan_en[node];
    end
  end

endmodule

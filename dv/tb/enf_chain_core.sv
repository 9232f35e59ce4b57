module enf_chain_core
  import enf_pkg::*;
  import enf_chain_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64,
    parameter int unsigned NODE       = 0,
    parameter int          KIND       = ChainTileCore
) (
    input  logic                  clk,
    input  logic [ChainCount-1:0] scan_si,
    input  logic                  scan_en,
    input  logic                  cg_en,
    output logic [ChainCount-1:0] scan_so
);

  timeunit 1ps; timeprecision 1ps;

  logic gate_enable;
  logic core_clock;

  // clock gate: enable latched while the clock is low
  always @(negedge clk) gate_enable <= cg_en && chain_kind[NODE] == KIND;
  assign core_clock = clk & gate_enable;

  if (KIND == ChainTileCore) begin : g_tile
    logic [TileCoreChains-1:0] core_scan_out;
    logic [              47:0] core_state;

    enf_tile_core_scan u_core (
        .clk        (core_clock),
        .scan_enable(scan_en),
        .scan_in    (scan_si[TileCoreChains-1:0]),
        .scan_out   (core_scan_out),
        .state      (core_state)
    );

    assign scan_so = {{(ChainCount - TileCoreChains) {1'b0}}, core_scan_out};

    // the net and value must match the fault line of the tile core's pattern file
    if (NODE == fault_tile_node(NODE_COUNT)) begin : g_fault
      initial begin
        while (!tile_fault_enable) @(posedge clk);
        force u_core.sum_ab_4 = 1'b0;
      end
    end
  end else begin : g_part
    logic [PartCoreChains-1:0] core_scan_out;
    logic [              29:0] core_state;

    enf_part_core_scan u_core (
        .clk        (core_clock),
        .scan_enable(scan_en),
        .scan_in    (scan_si[PartCoreChains-1:0]),
        .scan_out   (core_scan_out),
        .state      (core_state)
    );

    assign scan_so = {{(ChainCount - PartCoreChains) {1'b0}}, core_scan_out};
  end

endmodule

package enf_chain_pkg;
  import enf_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  // chain model kinds, as the reference model numbers them
  localparam int ChainBuffer = 0;
  localparam int ChainTileCore = 1;
  localparam int ChainPartCore = 2;
  localparam int DefaultChainLength = 16;

  // chains of the test cores
  localparam int TileCoreChains = 4;
  localparam int PartCoreChains = 3;

  // stuck-at fault of one tile core, as the pattern file names it
  localparam string TileFaultNet = "sum_ab_4";
  localparam int TileFaultValue = 0;

  int chain_kind[MaxNodeCount];
  int chain_length[MaxNodeCount];
  int chain_generation[MaxNodeCount];
  bit tile_fault_enable;

  // Gate-level cores sit on the first tiles and on two other partitions, with buffer chains
  // behind them. A full ring keeps its part cores outside the 48-tile example group.
  function automatic int tile_core_count(input int node_count);
    return (node_count >= 16) ? 8 : node_count / 2;
  endfunction

  function automatic int first_part_core(input int node_count);
    return (node_count > 50) ? 48 : tile_core_count(node_count);
  endfunction

  function automatic int first_buffer_node(input int node_count);
    return first_part_core(node_count) + 2;
  endfunction

  function automatic int fault_tile_node(input int node_count);
    return (tile_core_count(node_count) > 5) ? 5 : tile_core_count(node_count) - 1;
  endfunction

  function automatic bit has_tile_core(input int node, input int node_count);
    return node < tile_core_count(node_count);
  endfunction

  function automatic bit has_part_core(input int node, input int node_count);
    return node >= first_part_core(node_count) && node < first_part_core(node_count) + 2;
  endfunction

  // scan interface as seen at every node, for the scan checker
  typedef enum int {
    SEEN_SHIFT,
    SEEN_PULSE,
    SEEN_ENABLE
  } enf_scan_seen_e;

  typedef struct {
    enf_scan_seen_e        kind;
    longint                cycle;
    logic [ChainCount-1:0] vector;
    bit                    value;
  } enf_scan_seen_t;

  bit scan_recording;
  enf_scan_seen_t seen[MaxNodeCount][$];

  // scan_en and cg_en of every node in every cycle, for the level check
  typedef struct {
    longint cycle;
    bit     scan_enable;
    bit     clock_enable;
  } enf_scan_level_t;

  bit level_recording;
  enf_scan_level_t levels[MaxNodeCount][$];

  function automatic void record(input int node, input enf_scan_seen_e kind, input longint cycle,
                                 input logic [ChainCount-1:0] vector, input bit value);
    enf_scan_seen_t entry;
    entry.kind   = kind;
    entry.cycle  = cycle;
    entry.vector = vector;
    entry.value  = value;
    seen[node].push_back(entry);
  endfunction

endpackage

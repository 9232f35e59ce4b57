module enf_node_scan
  import enf_pkg::*;
  import enf_scan_pkg::*;
  import enf_node_pkg::*;
#(
    parameter bit ENABLE_COMPARE = 1'b1,
    localparam int unsigned IndexWidth = NodeIdWidth + 1
) (
    input logic clk,
    input logic partition_rst_n,

    // router
    input  enf_ring_word_t                  router_partition_word,
    input  logic           [IndexWidth-1:0] router_partition_index,
    input  logic                            router_status_enabled,
    output logic           [GroupCount-1:0] cfg_router_groups,
    output logic           [ WordWidth-1:0] scan_router_return_mask,
    output logic           [ WordWidth-1:0] scan_router_return_data,

    // node registers
    input  enf_cfg_stage_write_t                                    regs_cfg_stage,
    input  logic                                                    regs_cfg_commit,
    output logic                 [CfgStageWords-1:0][WordWidth-1:0] cfg_regs_stage,

    // memory test and repair
    input  logic mbist_scan_busy,
    input  logic action_results_clear,
    output logic scan_mbist_busy,

    // scan chains and clock gate
    output logic [ChainCount-1:0] scan_si,
    input  logic [ChainCount-1:0] scan_so,
    output logic                  scan_en,
    output logic                  cg_en,

    // status pages and flags
    output enf_cfg_t                                 cfg_status_config,
    output logic                                     cfg_status_valid,
    output logic                                     cfg_status_error,
    output logic                [PatternIdWidth-1:0] scan_status_held_pattern,
    output logic                                     scan_status_held_valid,
    output enf_scan_flags_t                          scan_status_flags,
    output enf_scan_results_t                        scan_status_results,
    output enf_scan_log_entry_t [  ScanLogDepth-1:0] scan_status_log
);

  enf_cfg_t cfg_header_config;
  logic     cfg_header_valid;

  // node configuration
  enf_node_cfg #(
      .ENABLE_COMPARE(ENABLE_COMPARE)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (partition_rst_n),
      .router_cfg_word  (router_partition_word),
      .router_cfg_index (router_partition_index),
      .regs_cfg_stage   (regs_cfg_stage),
      .regs_cfg_commit  (regs_cfg_commit),
      .cfg_regs_stage   (cfg_regs_stage),
      .cfg_status_config(cfg_status_config),
      .cfg_status_valid (cfg_status_valid),
      .cfg_status_error (cfg_status_error),
      .cfg_header_config(cfg_header_config),
      .cfg_header_valid (cfg_header_valid),
      .cfg_router_groups(cfg_router_groups)
  );

  // scan host, with the capture controller, comparator and fail log
  enf_scan_host #(
      .ENABLE_COMPARE(ENABLE_COMPARE)
  ) u_scan (
      .clk                     (clk),
      .rst_n                   (partition_rst_n),
      .router_scan_word        (router_partition_word),
      .router_scan_enabled     (router_status_enabled),
      .cfg_scan_config         (cfg_status_config),
      .cfg_scan_valid          (cfg_status_valid),
      .cfg_scan_header_config  (cfg_header_config),
      .cfg_scan_header_valid   (cfg_header_valid),
      .mbist_scan_busy         (mbist_scan_busy),
      .repair_scan_clear       (action_results_clear),
      .scan_mbist_busy         (scan_mbist_busy),
      .scan_router_return_mask (scan_router_return_mask),
      .scan_router_return_data (scan_router_return_data),
      .scan_si                 (scan_si),
      .scan_so                 (scan_so),
      .scan_en                 (scan_en),
      .cg_en                   (cg_en),
      .scan_status_held_pattern(scan_status_held_pattern),
      .scan_status_held_valid  (scan_status_held_valid),
      .scan_status_flags       (scan_status_flags),
      .scan_status_results     (scan_status_results),
      .scan_status_log         (scan_status_log)
  );

endmodule

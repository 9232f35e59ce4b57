module enf_node_store
  import enf_pkg::*;
  import enf_scan_pkg::*;
  import enf_node_pkg::*;
#(
    parameter bit ENABLE_BIRA = 1'b1,
    localparam int unsigned IndexWidth = NodeIdWidth + 1
) (
    input logic clk,
    input logic partition_rst_n,

    // repair actions
    input  enf_ring_word_t                   router_partition_word,
    input  logic            [IndexWidth-1:0] router_partition_index,
    input  enf_action_req_t                  regs_action_req,
    input  logic                             mbist_repair_busy,
    output logic                             repair_mbist_busy,
    output enf_cmd_error_t                   repair_mbist_error,
    output logic                             action_repair_soft,
    output logic                             action_repair_clear,
    output logic                             action_results_clear,

    // result store
    input  enf_bira_result_t  [ LaneCount-1:0] bira_store_result,
    input  enf_store_remove_t                  regs_store_remove,
    input  logic              [MemPerNode-1:0] repair_unrepairable,
    output enf_store_entry_t  [MemPerNode-1:0] store_entries,

    // status read ports
    input  logic            [PageWidth-1:0] router_status_page,
    input  logic            [PageWidth-1:0] router_status_select,
    input  logic            [PageWidth-1:0] regs_status_page,
    input  logic            [PageWidth-1:0] regs_status_word,
    input  logic                            regs_status_stage,
    output enf_part_flags_t                 status_node_flags,
    output logic            [WordWidth-1:0] status_router_page_word,
    output logic            [WordWidth-1:0] status_regs_page_word,

    // partition state shown on the status pages
    input enf_cfg_t                                                cfg_status_config,
    input logic                                                    cfg_status_valid,
    input logic                                                    cfg_status_error,
    input logic                [ CfgStageWords-1:0][WordWidth-1:0] cfg_regs_stage,
    input logic                [PatternIdWidth-1:0]                scan_status_held_pattern,
    input logic                                                    scan_status_held_valid,
    input enf_scan_flags_t                                         scan_status_flags,
    input enf_scan_results_t                                       scan_status_results,
    input enf_scan_log_entry_t [  ScanLogDepth-1:0]                scan_status_log,
    input enf_mbist_status_t                                       mbist_status,
    input enf_mem_log_entry_t  [   MemLogDepth-1:0]                mbist_status_log,
    input logic                                                    mbist_irq_error
);

  // repair actions from packets and the action register
  enf_repair_action #(
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_action (
      .clk                 (clk),
      .rst_n               (partition_rst_n),
      .router_action_word  (router_partition_word),
      .router_action_index (router_partition_index),
      .regs_action_req     (regs_action_req),
      .mbist_repair_busy   (mbist_repair_busy),
      .repair_mbist_busy   (repair_mbist_busy),
      .repair_mbist_error  (repair_mbist_error),
      .action_repair_soft  (action_repair_soft),
      .action_repair_clear (action_repair_clear),
      .action_results_clear(action_results_clear)
  );

  // result store, left out of a build without bira
  if (ENABLE_BIRA) begin : g_store

    enf_result_store #(
        .ENABLE_BIRA(ENABLE_BIRA)
    ) u_store (
        .clk                      (clk),
        .rst_n                    (partition_rst_n),
        .bira_store_result        (bira_store_result),
        .action_store_soft        (action_repair_soft),
        .action_store_clear       (action_repair_clear),
        .regs_store_remove        (regs_store_remove),
        .repair_store_unrepairable(repair_unrepairable),
        .store_entries            (store_entries)
    );

  end else begin : g_no_store

    // without analysis no result or removal arrives
    /* verilator lint_off UNUSEDSIGNAL */
    logic inputs_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign inputs_unused = ^{bira_store_result, regs_store_remove, repair_unrepairable};
    assign store_entries = '0;

  end

  // partition words of the status pages
  enf_node_part_status u_status (
      .router_status_page      (router_status_page),
      .router_status_select    (router_status_select),
      .regs_status_page        (regs_status_page),
      .regs_status_word        (regs_status_word),
      .regs_status_stage       (regs_status_stage),
      .cfg_status_config       (cfg_status_config),
      .cfg_status_valid        (cfg_status_valid),
      .cfg_status_error        (cfg_status_error),
      .cfg_regs_stage          (cfg_regs_stage),
      .scan_status_held_pattern(scan_status_held_pattern),
      .scan_status_held_valid  (scan_status_held_valid),
      .scan_status_flags       (scan_status_flags),
      .scan_status_results     (scan_status_results),
      .scan_status_log         (scan_status_log),
      .mbist_status            (mbist_status),
      .mbist_status_log        (mbist_status_log),
      .mbist_irq_error         (mbist_irq_error),
      .store_status_entries    (store_entries),
      .status_node_flags       (status_node_flags),
      .status_router_page_word (status_router_page_word),
      .status_regs_page_word   (status_regs_page_word)
  );

endmodule

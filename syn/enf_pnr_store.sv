module enf_pnr_store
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

    // status pages
    input  logic                [   NodeIdWidth-1:0] node_id,
    input  logic                                     router_status_results_lost,
    input  logic                                     router_status_enabled,
    input  logic                                     router_status_powered,
    input  logic                [     PageWidth-1:0] router_status_page,
    input  logic                [     PageWidth-1:0] router_status_select,
    input  logic                [     PageWidth-1:0] regs_status_page,
    input  logic                [     PageWidth-1:0] regs_status_word,
    input  enf_node_flags_t                          partition_status_flags,
    input  enf_cfg_t                                 gated_config,
    input  logic                [PatternIdWidth-1:0] gated_held_pattern,
    input  logic                                     gated_held_valid,
    input  enf_scan_results_t                        gated_scan_results,
    input  enf_scan_log_entry_t [  ScanLogDepth-1:0] gated_scan_log,
    input  enf_mbist_status_t                        gated_mbist_status,
    input  enf_mem_log_entry_t  [   MemLogDepth-1:0] gated_mbist_log,
    input  enf_store_entry_t    [    MemPerNode-1:0] gated_store_entries,
    input  enf_repair_state_t   [    MemPerNode-1:0] repair_state,
    output logic                                     status_flags_repair_pending,
    output logic                                     status_flags_unrepairable,
    output logic                [     WordWidth-1:0] status_router_node_word,
    output logic                [     WordWidth-1:0] status_router_page_word,
    output logic                [     WordWidth-1:0] status_regs_page_word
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

  // result store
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

  // status pages
  enf_node_status u_status (
      .node_id                    (node_id),
      .router_status_results_lost (router_status_results_lost),
      .router_status_enabled      (router_status_enabled),
      .router_status_powered      (router_status_powered),
      .router_status_page         (router_status_page),
      .router_status_select       (router_status_select),
      .regs_status_page           (regs_status_page),
      .regs_status_word           (regs_status_word),
      .partition_status_flags     (partition_status_flags),
      .cfg_status_config          (gated_config),
      .scan_status_held_pattern   (gated_held_pattern),
      .scan_status_held_valid     (gated_held_valid),
      .scan_status_results        (gated_scan_results),
      .scan_status_log            (gated_scan_log),
      .mbist_status               (gated_mbist_status),
      .mbist_status_log           (gated_mbist_log),
      .store_status_entries       (gated_store_entries),
      .repair_status_state        (repair_state),
      .repair_status_unrepairable (repair_unrepairable),
      .status_flags_repair_pending(status_flags_repair_pending),
      .status_flags_unrepairable  (status_flags_unrepairable),
      .status_router_node_word    (status_router_node_word),
      .status_router_page_word    (status_router_page_word),
      .status_regs_page_word      (status_regs_page_word)
  );

endmodule

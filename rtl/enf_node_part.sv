module enf_node_part
  import enf_pkg::*;
  import enf_scan_pkg::*;
  import enf_node_pkg::*;
#(
    parameter bit ENABLE_COMPARE = 1'b1,
    parameter bit ENABLE_BIRA    = 1'b1,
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

    // status read ports
    input  logic            [PageWidth-1:0] router_status_page,
    input  logic            [PageWidth-1:0] router_status_select,
    input  logic            [PageWidth-1:0] regs_status_page,
    input  logic            [PageWidth-1:0] regs_status_word,
    input  logic                            regs_status_stage,
    output enf_part_flags_t                 status_node_flags,
    output logic            [WordWidth-1:0] status_router_page_word,
    output logic            [WordWidth-1:0] status_regs_page_word,

    // node registers
    input enf_cfg_stage_write_t regs_cfg_stage,
    input logic                 regs_cfg_commit,
    input enf_action_req_t      regs_action_req,
    input enf_store_remove_t    regs_store_remove,

    // repair registers
    input  enf_repair_reg_t   [MemPerNode-1:0] repair_bira_applied,
    input  logic              [MemPerNode-1:0] repair_unrepairable,
    output enf_repair_reg_t   [MemPerNode-1:0] store_repair_slots,
    output enf_bira_verdict_t [ LaneCount-1:0] bira_repair_verdict,
    output logic                               action_repair_soft,
    output logic                               action_repair_clear,

    // scheduler
    output logic [2:0] node_sched_request,
    input  logic [2:0] sched_node_grant,

    // scan chains and clock gate
    output logic [ChainCount-1:0] scan_si,
    input  logic [ChainCount-1:0] scan_so,
    output logic                  scan_en,
    output logic                  cg_en,

    // memories
    output enf_mem_req_t  [MemPerNode-1:0]                   mem_req,
    input  logic          [MemPerNode-1:0][MemDataWidth-1:0] mem_rdata,
    input  enf_mem_desc_t [MemPerNode-1:0]                   mem_desc
);

  // configuration and scan host
  enf_cfg_t                                                cfg_status_config;
  logic                                                    cfg_status_valid;
  logic                                                    cfg_status_error;
  logic                [ CfgStageWords-1:0][WordWidth-1:0] cfg_regs_stage;
  logic                [PatternIdWidth-1:0]                scan_status_held_pattern;
  logic                                                    scan_status_held_valid;
  enf_scan_flags_t                                         scan_status_flags;
  enf_scan_results_t                                       scan_status_results;
  enf_scan_log_entry_t [  ScanLogDepth-1:0]                scan_status_log;
  logic                                                    scan_mbist_busy;

  // memory test, analysis and repair
  logic                                                    mbist_scan_busy;
  logic                                                    mbist_repair_busy;
  // read only by the bira, which a build without bira leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  enf_lane_event_t     [     LaneCount-1:0]                mbist_bira_start;
  enf_mem_fail_t       [     LaneCount-1:0]                mbist_bira_fail;
  enf_lane_event_t     [     LaneCount-1:0]                mbist_bira_done;
  logic                                                    mbist_bira_abort;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [     LaneCount-1:0]                bira_mbist_idle;
  enf_bira_result_t    [     LaneCount-1:0]                bira_store_result;
  enf_mbist_status_t                                       mbist_status;
  enf_mem_log_entry_t  [   MemLogDepth-1:0]                mbist_status_log;
  logic                                                    mbist_irq_error;
  enf_store_entry_t    [    MemPerNode-1:0]                store_entries;
  logic                                                    repair_mbist_busy;
  enf_cmd_error_t                                          repair_mbist_error;
  logic                                                    action_results_clear;

  // node configuration and scan host
  enf_node_scan #(
      .ENABLE_COMPARE(ENABLE_COMPARE)
  ) u_scan (
      .clk                     (clk),
      .partition_rst_n         (partition_rst_n),
      .router_partition_word   (router_partition_word),
      .router_partition_index  (router_partition_index),
      .router_status_enabled   (router_status_enabled),
      .cfg_router_groups       (cfg_router_groups),
      .scan_router_return_mask (scan_router_return_mask),
      .scan_router_return_data (scan_router_return_data),
      .regs_cfg_stage          (regs_cfg_stage),
      .regs_cfg_commit         (regs_cfg_commit),
      .cfg_regs_stage          (cfg_regs_stage),
      .mbist_scan_busy         (mbist_scan_busy),
      .action_results_clear    (action_results_clear),
      .scan_mbist_busy         (scan_mbist_busy),
      .scan_si                 (scan_si),
      .scan_so                 (scan_so),
      .scan_en                 (scan_en),
      .cg_en                   (cg_en),
      .cfg_status_config       (cfg_status_config),
      .cfg_status_valid        (cfg_status_valid),
      .cfg_status_error        (cfg_status_error),
      .scan_status_held_pattern(scan_status_held_pattern),
      .scan_status_held_valid  (scan_status_held_valid),
      .scan_status_flags       (scan_status_flags),
      .scan_status_results     (scan_status_results),
      .scan_status_log         (scan_status_log)
  );

  // memory-test engine with its lanes, collars and memory fail log
  enf_mbist #(
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_mbist (
      .clk                 (clk),
      .rst_n               (partition_rst_n),
      .router_mbist_word   (router_partition_word),
      .router_mbist_index  (router_partition_index),
      .router_mbist_enabled(router_status_enabled),
      .scan_mbist_busy     (scan_mbist_busy),
      .repair_mbist_busy   (repair_mbist_busy),
      .repair_mbist_error  (repair_mbist_error),
      .repair_mbist_clear  (action_results_clear),
      .mbist_scan_busy     (mbist_scan_busy),
      .mbist_repair_busy   (mbist_repair_busy),
      .node_sched_request  (node_sched_request),
      .sched_node_grant    (sched_node_grant),
      .mem_req             (mem_req),
      .mem_rdata           (mem_rdata),
      .mem_desc            (mem_desc),
      .mbist_bira_start    (mbist_bira_start),
      .mbist_bira_fail     (mbist_bira_fail),
      .mbist_bira_done     (mbist_bira_done),
      .mbist_bira_abort    (mbist_bira_abort),
      .bira_mbist_idle     (bira_mbist_idle),
      .mbist_status        (mbist_status),
      .mbist_status_log    (mbist_status_log),
      .mbist_irq_error     (mbist_irq_error)
  );

  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      store_repair_slots[memory] = store_entries[memory].slots;
    end
  end

  // redundancy analysis per lane, left out of a build without bira
  if (ENABLE_BIRA) begin : g_bira

    for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
      enf_bira u_bira (
          .clk                (clk),
          .rst_n              (partition_rst_n),
          .repair_bira_applied(repair_bira_applied),
          .store_bira_pending (store_repair_slots),
          .mbist_bira_start   (mbist_bira_start[lane]),
          .mbist_bira_fail    (mbist_bira_fail[lane]),
          .mbist_bira_done    (mbist_bira_done[lane]),
          .mbist_bira_abort   (mbist_bira_abort),
          .bira_store_result  (bira_store_result[lane]),
          .bira_mbist_idle    (bira_mbist_idle[lane])
      );
    end

  end else begin : g_no_bira

    // the applied repairs are read only by the analysis
    /* verilator lint_off UNUSEDSIGNAL */
    logic applied_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign applied_unused    = ^repair_bira_applied;
    assign bira_store_result = '0;
    assign bira_mbist_idle   = '1;

  end

  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      bira_repair_verdict[lane].valid      = bira_store_result[lane].valid;
      bira_repair_verdict[lane].memory     = bira_store_result[lane].memory;
      bira_repair_verdict[lane].failed     = bira_store_result[lane].failed;
      bira_repair_verdict[lane].repairable = bira_store_result[lane].repairable;
    end
  end

  // repair actions, result store and the partition words of the status pages
  enf_node_store #(
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_store (
      .clk                     (clk),
      .partition_rst_n         (partition_rst_n),
      .router_partition_word   (router_partition_word),
      .router_partition_index  (router_partition_index),
      .regs_action_req         (regs_action_req),
      .mbist_repair_busy       (mbist_repair_busy),
      .repair_mbist_busy       (repair_mbist_busy),
      .repair_mbist_error      (repair_mbist_error),
      .action_repair_soft      (action_repair_soft),
      .action_repair_clear     (action_repair_clear),
      .action_results_clear    (action_results_clear),
      .bira_store_result       (bira_store_result),
      .regs_store_remove       (regs_store_remove),
      .repair_unrepairable     (repair_unrepairable),
      .store_entries           (store_entries),
      .router_status_page      (router_status_page),
      .router_status_select    (router_status_select),
      .regs_status_page        (regs_status_page),
      .regs_status_word        (regs_status_word),
      .regs_status_stage       (regs_status_stage),
      .status_node_flags       (status_node_flags),
      .status_router_page_word (status_router_page_word),
      .status_regs_page_word   (status_regs_page_word),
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
      .mbist_irq_error         (mbist_irq_error)
  );

endmodule

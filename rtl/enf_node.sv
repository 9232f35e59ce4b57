module enf_node
  import enf_pkg::*;
  import enf_scan_pkg::*;
  import enf_node_pkg::*;
#(
    parameter bit ENABLE_COMPARE = 1'b1,
    parameter bit ENABLE_BIRA    = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NodeIdWidth-1:0] node_id,
    input logic                   node_power_on,
    input logic                   regs_node_enable,

    // data ring
    input  enf_ring_word_t ring_in_word,
    output enf_ring_word_t ring_out_word,

    // control ring
    input  enf_ctrl_word_t ctrl_in_word,
    output enf_ctrl_word_t ctrl_out_word,

    // scheduler and interrupt
    output logic [2:0] node_sched_request,
    input  logic [2:0] sched_node_grant,
    output logic       node_regs_irq,

    // scan chains and clock gate
    output logic [ChainCount-1:0] scan_si,
    input  logic [ChainCount-1:0] scan_so,
    output logic                  scan_en,
    output logic                  cg_en,

    // memories
    output enf_mem_req_t    [MemPerNode-1:0]                   mem_req,
    input  logic            [MemPerNode-1:0][MemDataWidth-1:0] mem_rdata,
    input  enf_mem_desc_t   [MemPerNode-1:0]                   mem_desc,
    output enf_repair_reg_t [MemPerNode-1:0]                   mem_repair
);

  localparam int unsigned IndexWidth = NodeIdWidth + 1;

  // router
  logic                                                      partition_rst_n;
  logic                                                      partition_on;
  enf_ring_word_t                                            router_partition_word;
  logic                  [    IndexWidth-1:0]                router_partition_index;
  logic                  [    GroupCount-1:0]                cfg_router_groups;
  logic                  [     PageWidth-1:0]                router_status_page;
  logic                  [     PageWidth-1:0]                router_status_select;
  logic                                                      router_status_results_lost;
  logic                                                      router_status_enabled;
  logic                                                      router_status_powered;
  logic                                                      router_regs_available;
  logic                  [     WordWidth-1:0]                status_router_node_word;
  logic                  [     WordWidth-1:0]                status_router_page_word;
  logic                  [     WordWidth-1:0]                scan_router_return_mask;
  logic                  [     WordWidth-1:0]                scan_router_return_data;

  // control-ring stop and registers
  enf_ctrl_word_t                                            stop_regs_access;
  logic                  [     WordWidth-1:0]                regs_stop_data;
  logic                                                      regs_stop_error;
  logic                                                      regs_router_clear_lost;
  logic                  [     PageWidth-1:0]                regs_status_page;
  logic                  [     PageWidth-1:0]                regs_status_word;
  logic                  [     WordWidth-1:0]                status_regs_page_word;
  logic                  [   NodeIrqBits-1:0]                irq_regs_status;
  logic                  [   NodeIrqBits-1:0]                irq_regs_enable;
  logic                  [   NodeIrqBits-1:0]                regs_irq_clear;
  enf_irq_enable_write_t                                     regs_irq_enable;
  enf_slot_merge_t                                           regs_repair_merge;
  logic                                                      regs_repair_clear_fused;
  enf_cfg_stage_write_t                                      regs_cfg_stage;
  logic                                                      regs_cfg_commit;
  enf_action_req_t                                           regs_action_req;
  // read only by the bira and result store, which a build without bira leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  enf_store_remove_t                                         regs_store_remove;
  /* verilator lint_on UNUSEDSIGNAL */

  // configuration and scan host
  enf_cfg_t                                                  cfg_status_config;
  logic                                                      cfg_status_valid;
  logic                                                      cfg_status_error;
  enf_cfg_t                                                  cfg_header_config;
  logic                                                      cfg_header_valid;
  logic                  [ CfgStageWords-1:0][WordWidth-1:0] cfg_regs_stage;
  logic                  [PatternIdWidth-1:0]                scan_status_held_pattern;
  logic                                                      scan_status_held_valid;
  enf_scan_flags_t                                           scan_status_flags;
  enf_scan_results_t                                         scan_status_results;
  enf_scan_log_entry_t   [  ScanLogDepth-1:0]                scan_status_log;
  logic                                                      scan_mbist_busy;

  // memory test, analysis and repair
  logic                                                      mbist_scan_busy;
  logic                                                      mbist_repair_busy;
  // read only by the bira, which a build without bira leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  enf_lane_event_t       [     LaneCount-1:0]                mbist_bira_start;
  enf_mem_fail_t         [     LaneCount-1:0]                mbist_bira_fail;
  enf_lane_event_t       [     LaneCount-1:0]                mbist_bira_done;
  logic                                                      mbist_bira_abort;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  [     LaneCount-1:0]                bira_mbist_idle;
  enf_mbist_status_t                                         mbist_status;
  enf_mem_log_entry_t    [   MemLogDepth-1:0]                mbist_status_log;
  logic                                                      mbist_irq_error;
  enf_bira_result_t      [     LaneCount-1:0]                bira_store_result;
  enf_store_entry_t      [    MemPerNode-1:0]                store_entries;
  logic                                                      repair_mbist_busy;
  enf_cmd_error_t                                            repair_mbist_error;
  logic                                                      action_repair_soft;
  logic                                                      action_repair_clear;
  logic                                                      action_results_clear;
  enf_repair_state_t     [    MemPerNode-1:0]                repair_state;
  logic                  [    MemPerNode-1:0]                repair_unrepairable;

  // partition outputs seen by the always-on part
  logic                  [    GroupCount-1:0]                gated_groups;
  logic                  [     WordWidth-1:0]                gated_return_mask;
  logic                  [     WordWidth-1:0]                gated_return_data;
  logic                  [               2:0]                mbist_sched_request;
  enf_cfg_t                                                  gated_config;
  logic                                                      gated_config_valid;
  logic                                                      gated_config_error;
  logic                  [ CfgStageWords-1:0][WordWidth-1:0] gated_stage;
  logic                  [PatternIdWidth-1:0]                gated_held_pattern;
  logic                                                      gated_held_valid;
  enf_scan_flags_t                                           gated_scan_flags;
  enf_scan_results_t                                         gated_scan_results;
  enf_scan_log_entry_t   [  ScanLogDepth-1:0]                gated_scan_log;
  enf_mbist_status_t                                         gated_mbist_status;
  enf_mem_log_entry_t    [   MemLogDepth-1:0]                gated_mbist_log;
  logic                                                      gated_mbist_error;
  enf_bira_result_t      [     LaneCount-1:0]                gated_bira_result;
  enf_store_entry_t      [    MemPerNode-1:0]                gated_store_entries;
  logic                                                      gated_repair_soft;
  logic                                                      gated_repair_clear;

  // node flags
  logic                                                      status_flags_repair_pending;
  logic                                                      status_flags_unrepairable;
  logic                                                      mbist_dropped;
  enf_node_flags_t                                           partition_status_flags;
  enf_node_irq_t                                             flags_irq_level;

  // always-on router
  enf_ring_router u_router (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .node_id_i                 (node_id),
      .node_power_on             (node_power_on),
      .regs_node_enable          (regs_node_enable),
      .ring_in_word              (ring_in_word),
      .ring_out_word             (ring_out_word),
      .router_partition_rst_n    (partition_rst_n),
      .router_partition_word     (router_partition_word),
      .router_partition_index    (router_partition_index),
      .cfg_router_groups         (gated_groups),
      .router_status_page        (router_status_page),
      .router_status_select      (router_status_select),
      .router_status_results_lost(router_status_results_lost),
      .router_status_enabled     (router_status_enabled),
      .router_status_powered     (router_status_powered),
      .status_router_node_word   (status_router_node_word),
      .status_router_page_word   (status_router_page_word),
      .scan_router_return_mask   (gated_return_mask),
      .scan_router_return_data   (gated_return_data),
      .regs_router_clear_lost    (regs_router_clear_lost),
      .router_regs_available     (router_regs_available),
      .router_regs_partition_on  (partition_on)
  );

  // always-on control-ring stop and node registers
  enf_ctrl_stop u_stop (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (node_id),
      .ctrl_in_word    (ctrl_in_word),
      .ctrl_out_word   (ctrl_out_word),
      .stop_regs_access(stop_regs_access),
      .regs_stop_data  (regs_stop_data),
      .regs_stop_error (regs_stop_error)
  );

  enf_node_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .node_id                 (node_id),
      .stop_regs_access        (stop_regs_access),
      .regs_stop_data          (regs_stop_data),
      .regs_stop_error         (regs_stop_error),
      .router_regs_powered     (router_status_powered),
      .router_regs_enabled     (router_status_enabled),
      .router_regs_available   (router_regs_available),
      .router_regs_results_lost(router_status_results_lost),
      .router_regs_partition_on(partition_on),
      .regs_router_clear_lost  (regs_router_clear_lost),
      .status_regs_node_word   (status_router_node_word),
      .regs_status_page        (regs_status_page),
      .regs_status_word        (regs_status_word),
      .status_regs_page_word   (status_regs_page_word),
      .irq_regs_status         (irq_regs_status),
      .irq_regs_enable         (irq_regs_enable),
      .regs_irq_clear          (regs_irq_clear),
      .regs_irq_enable         (regs_irq_enable),
      .repair_regs_unrepairable(repair_unrepairable),
      .regs_repair_merge       (regs_repair_merge),
      .regs_repair_clear_fused (regs_repair_clear_fused),
      .cfg_regs_stage          (gated_stage),
      .regs_cfg_stage          (regs_cfg_stage),
      .regs_cfg_commit         (regs_cfg_commit),
      .regs_action_req         (regs_action_req),
      .regs_store_remove       (regs_store_remove)
  );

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
      .node_sched_request  (mbist_sched_request),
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

  // redundancy analysis per lane and the result store, left out of a build without bira
  if (ENABLE_BIRA) begin : g_bira

    enf_repair_reg_t [MemPerNode-1:0] store_pending;

    always_comb begin
      for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
        store_pending[memory] = store_entries[memory].slots;
      end
    end

    for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
      enf_bira u_bira (
          .clk                (clk),
          .rst_n              (partition_rst_n),
          .repair_bira_applied(mem_repair),
          .store_bira_pending (store_pending),
          .mbist_bira_start   (mbist_bira_start[lane]),
          .mbist_bira_fail    (mbist_bira_fail[lane]),
          .mbist_bira_done    (mbist_bira_done[lane]),
          .mbist_bira_abort   (mbist_bira_abort),
          .bira_store_result  (bira_store_result[lane]),
          .bira_mbist_idle    (bira_mbist_idle[lane])
      );
    end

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

  end else begin : g_no_bira

    assign bira_store_result = '0;
    assign bira_mbist_idle   = '1;
    assign store_entries     = '0;

  end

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

  // always-on repair registers, fused bits and unrepairable flags
  enf_repair_regs #(
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_repair (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_repair_merge      (regs_repair_merge),
      .regs_repair_clear_fused(regs_repair_clear_fused),
      .action_repair_soft     (gated_repair_soft),
      .store_entries          (gated_store_entries),
      .action_repair_clear    (gated_repair_clear),
      .bira_store_result      (gated_bira_result),
      .mem_repair             (mem_repair),
      .repair_state           (repair_state),
      .repair_unrepairable    (repair_unrepairable)
  );

  // partition outputs are held low while the partition is in reset
  always_comb begin
    gated_groups        = partition_on ? cfg_router_groups : '0;
    gated_return_mask   = partition_on ? scan_router_return_mask : '0;
    gated_return_data   = partition_on ? scan_router_return_data : '0;
    gated_config        = partition_on ? cfg_status_config : '0;
    gated_config_valid  = partition_on && cfg_status_valid;
    gated_config_error  = partition_on && cfg_status_error;
    gated_stage         = partition_on ? cfg_regs_stage : '0;
    gated_held_pattern  = partition_on ? scan_status_held_pattern : '0;
    gated_held_valid    = partition_on && scan_status_held_valid;
    gated_scan_flags    = partition_on ? scan_status_flags : '0;
    gated_scan_results  = partition_on ? scan_status_results : '0;
    gated_scan_log      = partition_on ? scan_status_log : '0;
    gated_mbist_status  = partition_on ? mbist_status : '0;
    gated_mbist_log     = partition_on ? mbist_status_log : '0;
    gated_mbist_error   = partition_on && mbist_irq_error;
    gated_bira_result   = partition_on ? bira_store_result : '0;
    gated_store_entries = partition_on ? store_entries : '0;
    gated_repair_soft   = partition_on && action_repair_soft;
    gated_repair_clear  = partition_on && action_repair_clear;
  end

  assign node_sched_request = partition_on ? mbist_sched_request : '0;

  // status pages
  assign mbist_dropped = gated_mbist_status.log_overflow != '0;

  always_comb begin
    partition_status_flags = '0;
    partition_status_flags.config_valid = gated_config_valid;
    partition_status_flags.config_error = gated_config_error;
    partition_status_flags.results_pending = gated_scan_flags.results_pending;
    partition_status_flags.scan_fail = gated_scan_flags.scan_fail;
    partition_status_flags.invalid_pattern = gated_scan_flags.invalid_pattern;
    partition_status_flags.unobserved_pattern = gated_scan_flags.unobserved_pattern;
    partition_status_flags.capture_overrun = gated_scan_flags.capture_overrun;
    partition_status_flags.fail_log_overflow = gated_scan_flags.fail_log_overflow || mbist_dropped;
    partition_status_flags.stream_error = gated_scan_flags.stream_error;
    partition_status_flags.mbist_busy = gated_mbist_status.busy;
    partition_status_flags.mbist_done = gated_mbist_status.done;
    partition_status_flags.mbist_fail = gated_mbist_status.fail;
    partition_status_flags.unrepairable = status_flags_unrepairable;
    partition_status_flags.repair_pending = status_flags_repair_pending;
  end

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

  // node interrupts
  always_comb begin
    flags_irq_level                 = '0;
    flags_irq_level.mbist_done      = gated_mbist_status.done;
    flags_irq_level.mbist_fail      = gated_mbist_status.fail;
    flags_irq_level.unrepairable    = status_flags_unrepairable;
    flags_irq_level.scan_fail       = gated_scan_flags.scan_fail;
    flags_irq_level.config_error    = gated_config_error;
    flags_irq_level.stream_error    = gated_scan_flags.stream_error;
    flags_irq_level.capture_overrun = gated_scan_flags.capture_overrun;
    flags_irq_level.command_error   = gated_mbist_error;
    flags_irq_level.results_lost    = router_status_results_lost;
  end

  enf_node_irq u_irq (
      .clk            (clk),
      .rst_n          (rst_n),
      .flags_irq_level(flags_irq_level),
      .regs_irq_clear (regs_irq_clear),
      .regs_irq_enable(regs_irq_enable),
      .irq_regs_status(irq_regs_status),
      .irq_regs_enable(irq_regs_enable),
      .node_regs_irq  (node_regs_irq)
  );

endmodule

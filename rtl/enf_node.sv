module enf_node
  import enf_pkg::*;
  import enf_scan_pkg::*;
#(
    parameter bit ENABLE_COMPARE = 1'b1,
    // selects the bira, which is not built yet
    /* verilator lint_off UNUSEDPARAM */
    parameter bit ENABLE_BIRA    = 1'b1
    /* verilator lint_on UNUSEDPARAM */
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [2:0] sched_node_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       node_regs_irq,

    // scan chains and clock gate
    output logic [ChainCount-1:0] scan_si,
    input  logic [ChainCount-1:0] scan_so,
    output logic                  scan_en,
    output logic                  cg_en,

    // memories
    output enf_mem_req_t    [MemPerNode-1:0]                   mem_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            [MemPerNode-1:0][MemDataWidth-1:0] mem_rdata,
    input  enf_mem_desc_t   [MemPerNode-1:0]                   mem_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output enf_repair_reg_t [MemPerNode-1:0]                   mem_repair
);

  localparam int unsigned IndexWidth = NodeIdWidth + 1;

  logic                                     partition_rst_n;
  enf_ring_word_t                           router_partition_word;
  logic                [    IndexWidth-1:0] router_partition_index;
  logic                [    GroupCount-1:0] cfg_router_groups;

  logic                [     PageWidth-1:0] router_status_page;
  logic                [     PageWidth-1:0] router_status_select;
  logic                                     router_status_results_lost;
  logic                                     router_status_enabled;
  logic                                     router_status_powered;
  logic                [     WordWidth-1:0] status_router_node_word;
  logic                [     WordWidth-1:0] status_router_page_word;
  logic                [     WordWidth-1:0] scan_router_return_mask;
  logic                [     WordWidth-1:0] scan_router_return_data;

  enf_cfg_t                                 cfg_status_config;
  logic                                     cfg_status_valid;
  logic                                     cfg_status_error;
  enf_node_flags_t                          partition_status_flags;
  logic                [PatternIdWidth-1:0] scan_status_held_pattern;
  logic                                     scan_status_held_valid;
  enf_scan_flags_t                          scan_status_flags;
  enf_scan_results_t                        scan_status_results;
  enf_scan_log_entry_t [  ScanLogDepth-1:0] scan_status_log;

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
      .cfg_router_groups         (cfg_router_groups),
      .router_status_page        (router_status_page),
      .router_status_select      (router_status_select),
      .router_status_results_lost(router_status_results_lost),
      .router_status_enabled     (router_status_enabled),
      .router_status_powered     (router_status_powered),
      .status_router_node_word   (status_router_node_word),
      .status_router_page_word   (status_router_page_word),
      .scan_router_return_mask   (scan_router_return_mask),
      .scan_router_return_data   (scan_router_return_data)
  );

  // node configuration
  enf_node_cfg #(
      .ENABLE_COMPARE(ENABLE_COMPARE)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (partition_rst_n),
      .router_cfg_word  (router_partition_word),
      .router_cfg_index (router_partition_index),
      .cfg_status_config(cfg_status_config),
      .cfg_status_valid (cfg_status_valid),
      .cfg_status_error (cfg_status_error),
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
      // mbist engine and repair actions, not yet built
      .mbist_scan_busy         (1'b0),
      .repair_scan_clear       (1'b0),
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

  // status pages
  always_comb begin
    partition_status_flags                    = '0;
    partition_status_flags.config_valid       = cfg_status_valid;
    partition_status_flags.config_error       = cfg_status_error;
    partition_status_flags.results_pending    = scan_status_flags.results_pending;
    partition_status_flags.scan_fail          = scan_status_flags.scan_fail;
    partition_status_flags.invalid_pattern    = scan_status_flags.invalid_pattern;
    partition_status_flags.unobserved_pattern = scan_status_flags.unobserved_pattern;
    partition_status_flags.capture_overrun    = scan_status_flags.capture_overrun;
    partition_status_flags.fail_log_overflow  = scan_status_flags.fail_log_overflow;
    partition_status_flags.stream_error       = scan_status_flags.stream_error;
  end

  enf_node_status u_status (
      .node_id                   (node_id),
      .router_status_results_lost(router_status_results_lost),
      .router_status_enabled     (router_status_enabled),
      .router_status_powered     (router_status_powered),
      .router_status_page        (router_status_page),
      .router_status_select      (router_status_select),
      .partition_status_flags    (partition_status_flags),
      .cfg_status_config         (cfg_status_config),
      .scan_status_held_pattern  (scan_status_held_pattern),
      .scan_status_held_valid    (scan_status_held_valid),
      .scan_status_results       (scan_status_results),
      .scan_status_log           (scan_status_log),
      .status_router_node_word   (status_router_node_word),
      .status_router_page_word   (status_router_page_word)
  );

  // mbist engine, not yet built
  assign mem_req = '0;
  assign node_sched_request = '0;
  assign node_regs_irq = 1'b0;

  // bira, not yet built, so unrepairable and repair_pending stay low

  // control ring stop, not yet built, so only its hop register and no repair registers
  assign mem_repair = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_out_word <= '0;
    end else begin
      ctrl_out_word <= ctrl_in_word;
    end
  end

endmodule

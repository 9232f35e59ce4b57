module enf_node_aon
  import enf_pkg::*;
  import enf_node_pkg::*;
#(
    parameter bit ENABLE_BIRA = 1'b1,
    localparam int unsigned IndexWidth = NodeIdWidth + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NodeIdWidth-1:0] node_id,
    input logic                   node_power_on,
    input logic                   regs_node_enable,

    // rings
    input  enf_ring_word_t ring_in_word,
    output enf_ring_word_t ring_out_word,
    input  enf_ctrl_word_t ctrl_in_word,
    output enf_ctrl_word_t ctrl_out_word,

    // partition reset and delivery
    output logic                            partition_rst_n,
    output logic                            partition_on,
    output enf_ring_word_t                  router_partition_word,
    output logic           [IndexWidth-1:0] router_partition_index,
    output logic                            router_status_enabled,
    input  logic           [GroupCount-1:0] gated_groups,
    input  logic           [ WordWidth-1:0] gated_return_mask,
    input  logic           [ WordWidth-1:0] gated_return_data,

    // status read ports
    output logic            [PageWidth-1:0] router_status_page,
    output logic            [PageWidth-1:0] router_status_select,
    output logic            [PageWidth-1:0] regs_status_page,
    output logic            [PageWidth-1:0] regs_status_word,
    output logic                            regs_status_stage,
    input  enf_part_flags_t                 gated_flags,
    input  logic            [WordWidth-1:0] gated_router_page_word,
    input  logic            [WordWidth-1:0] gated_regs_page_word,

    // partition registers
    output enf_cfg_stage_write_t regs_cfg_stage,
    output logic                 regs_cfg_commit,
    output enf_action_req_t      regs_action_req,
    output enf_store_remove_t    regs_store_remove,

    // repair registers
    input  logic                               gated_repair_soft,
    input  logic                               gated_repair_clear,
    input  enf_repair_reg_t   [MemPerNode-1:0] gated_store_slots,
    input  enf_bira_verdict_t [ LaneCount-1:0] gated_bira_verdict,
    output enf_repair_reg_t   [MemPerNode-1:0] mem_repair,
    output logic              [MemPerNode-1:0] repair_unrepairable,

    // interrupt
    output logic node_regs_irq
);

  enf_ctrl_word_t                          stop_regs_access;
  logic                  [  WordWidth-1:0] regs_stop_data;
  logic                                    regs_stop_error;
  logic                                    regs_router_clear_lost;
  logic                                    router_regs_available;
  logic                                    router_status_results_lost;
  logic                                    router_status_powered;
  logic                  [  WordWidth-1:0] status_router_node_word;
  logic                  [  WordWidth-1:0] status_router_page_word;
  logic                  [  WordWidth-1:0] status_regs_page_word;
  logic                  [NodeIrqBits-1:0] irq_regs_status;
  logic                  [NodeIrqBits-1:0] irq_regs_enable;
  logic                  [NodeIrqBits-1:0] regs_irq_clear;
  enf_irq_enable_write_t                   regs_irq_enable;
  enf_slot_merge_t                         regs_repair_merge;
  logic                                    regs_repair_clear_fused;
  enf_repair_state_t     [ MemPerNode-1:0] repair_state;
  enf_node_irq_t                           flags_irq_level;
  logic                                    aon_rst_n;

  // every always-on flop takes the core reset from a synchronizer of this node, because the
  // incoming reset crosses the ring from the head and cannot be timed to every node in one cycle.
  // The router's power-on and partition reset synchronizers take the incoming reset, so the
  // partition release does not wait for this one.
  enf_reset_sync u_core_reset_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n  (aon_rst_n),
      .rst_released()
  );

  // router
  enf_ring_router u_router (
      .clk                       (clk),
      .rst_n                     (aon_rst_n),
      .core_rst_n                (rst_n),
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

  // control-ring stop and node registers
  enf_ctrl_stop u_stop (
      .clk             (clk),
      .rst_n           (aon_rst_n),
      .node_id         (node_id),
      .ctrl_in_word    (ctrl_in_word),
      .ctrl_out_word   (ctrl_out_word),
      .stop_regs_access(stop_regs_access),
      .regs_stop_data  (regs_stop_data),
      .regs_stop_error (regs_stop_error)
  );

  enf_node_regs u_regs (
      .clk                     (clk),
      .rst_n                   (aon_rst_n),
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
      .regs_status_stage       (regs_status_stage),
      .status_regs_page_word   (status_regs_page_word),
      .irq_regs_status         (irq_regs_status),
      .irq_regs_enable         (irq_regs_enable),
      .regs_irq_clear          (regs_irq_clear),
      .regs_irq_enable         (regs_irq_enable),
      .repair_regs_unrepairable(repair_unrepairable),
      .regs_repair_merge       (regs_repair_merge),
      .regs_repair_clear_fused (regs_repair_clear_fused),
      .regs_cfg_stage          (regs_cfg_stage),
      .regs_cfg_commit         (regs_cfg_commit),
      .regs_action_req         (regs_action_req),
      .regs_store_remove       (regs_store_remove)
  );

  // repair registers, fused bits and unrepairable flags
  enf_repair_regs #(
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_repair (
      .clk                    (clk),
      .rst_n                  (aon_rst_n),
      .regs_repair_merge      (regs_repair_merge),
      .regs_repair_clear_fused(regs_repair_clear_fused),
      .action_repair_soft     (gated_repair_soft),
      .store_repair_slots     (gated_store_slots),
      .action_repair_clear    (gated_repair_clear),
      .bira_repair_verdict    (gated_bira_verdict),
      .mem_repair             (mem_repair),
      .repair_state           (repair_state),
      .repair_unrepairable    (repair_unrepairable)
  );

  // node status word and status pages
  enf_node_status u_status (
      .node_id                   (node_id),
      .router_status_results_lost(router_status_results_lost),
      .router_status_enabled     (router_status_enabled),
      .router_status_powered     (router_status_powered),
      .router_status_page        (router_status_page),
      .router_status_select      (router_status_select),
      .regs_status_page          (regs_status_page),
      .regs_status_word          (regs_status_word),
      .regs_status_stage         (regs_status_stage),
      .part_status_flags         (gated_flags),
      .part_status_router_word   (gated_router_page_word),
      .part_status_regs_word     (gated_regs_page_word),
      .repair_status_state       (repair_state),
      .repair_status_unrepairable(repair_unrepairable),
      .status_router_node_word   (status_router_node_word),
      .status_router_page_word   (status_router_page_word),
      .status_regs_page_word     (status_regs_page_word)
  );

  // node interrupts
  always_comb begin
    flags_irq_level                 = '0;
    flags_irq_level.mbist_done      = gated_flags.mbist_done;
    flags_irq_level.mbist_fail      = gated_flags.mbist_fail;
    flags_irq_level.unrepairable    = repair_unrepairable != '0;
    flags_irq_level.scan_fail       = gated_flags.scan_fail;
    flags_irq_level.config_error    = gated_flags.config_error;
    flags_irq_level.stream_error    = gated_flags.stream_error;
    flags_irq_level.capture_overrun = gated_flags.capture_overrun;
    flags_irq_level.command_error   = gated_flags.command_error;
    flags_irq_level.results_lost    = router_status_results_lost;
  end

  enf_node_irq u_irq (
      .clk            (clk),
      .rst_n          (aon_rst_n),
      .flags_irq_level(flags_irq_level),
      .regs_irq_clear (regs_irq_clear),
      .regs_irq_enable(regs_irq_enable),
      .irq_regs_status(irq_regs_status),
      .irq_regs_enable(irq_regs_enable),
      .node_regs_irq  (node_regs_irq)
  );

endmodule

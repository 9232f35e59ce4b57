module enf_node
  import enf_pkg::*;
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

  // always-on part to partition
  logic                                  partition_rst_n;
  logic                                  partition_on;
  enf_ring_word_t                        router_partition_word;
  logic                 [IndexWidth-1:0] router_partition_index;
  logic                                  router_status_enabled;
  logic                 [ PageWidth-1:0] router_status_page;
  logic                 [ PageWidth-1:0] router_status_select;
  logic                 [ PageWidth-1:0] regs_status_page;
  logic                 [ PageWidth-1:0] regs_status_word;
  logic                                  regs_status_stage;
  enf_cfg_stage_write_t                  regs_cfg_stage;
  logic                                  regs_cfg_commit;
  enf_action_req_t                       regs_action_req;
  enf_store_remove_t                     regs_store_remove;
  logic                 [MemPerNode-1:0] repair_unrepairable;

  // partition outputs
  enf_part_flags_t                       part_flags;
  logic                 [GroupCount-1:0] part_groups;
  logic                 [ WordWidth-1:0] part_return_mask;
  logic                 [ WordWidth-1:0] part_return_data;
  logic                 [ WordWidth-1:0] part_router_page_word;
  logic                 [ WordWidth-1:0] part_regs_page_word;
  enf_repair_reg_t      [MemPerNode-1:0] part_store_slots;
  enf_bira_verdict_t    [ LaneCount-1:0] part_bira_verdict;
  logic                                  part_repair_soft;
  logic                                  part_repair_clear;
  logic                 [           2:0] part_sched_request;

  // the same after isolation
  enf_part_flags_t                       gated_flags;
  logic                 [GroupCount-1:0] gated_groups;
  logic                 [ WordWidth-1:0] gated_return_mask;
  logic                 [ WordWidth-1:0] gated_return_data;
  logic                 [ WordWidth-1:0] gated_router_page_word;
  logic                 [ WordWidth-1:0] gated_regs_page_word;
  enf_repair_reg_t      [MemPerNode-1:0] gated_store_slots;
  enf_bira_verdict_t    [ LaneCount-1:0] gated_bira_verdict;
  logic                                  gated_repair_soft;
  logic                                  gated_repair_clear;

  // router, control-ring stop, node and repair registers, status and interrupts
  enf_node_aon #(
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_aon (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .node_id               (node_id),
      .node_power_on         (node_power_on),
      .regs_node_enable      (regs_node_enable),
      .ring_in_word          (ring_in_word),
      .ring_out_word         (ring_out_word),
      .ctrl_in_word          (ctrl_in_word),
      .ctrl_out_word         (ctrl_out_word),
      .partition_rst_n       (partition_rst_n),
      .partition_on          (partition_on),
      .router_partition_word (router_partition_word),
      .router_partition_index(router_partition_index),
      .router_status_enabled (router_status_enabled),
      .gated_groups          (gated_groups),
      .gated_return_mask     (gated_return_mask),
      .gated_return_data     (gated_return_data),
      .router_status_page    (router_status_page),
      .router_status_select  (router_status_select),
      .regs_status_page      (regs_status_page),
      .regs_status_word      (regs_status_word),
      .regs_status_stage     (regs_status_stage),
      .gated_flags           (gated_flags),
      .gated_router_page_word(gated_router_page_word),
      .gated_regs_page_word  (gated_regs_page_word),
      .regs_cfg_stage        (regs_cfg_stage),
      .regs_cfg_commit       (regs_cfg_commit),
      .regs_action_req       (regs_action_req),
      .regs_store_remove     (regs_store_remove),
      .gated_repair_soft     (gated_repair_soft),
      .gated_repair_clear    (gated_repair_clear),
      .gated_store_slots     (gated_store_slots),
      .gated_bira_verdict    (gated_bira_verdict),
      .mem_repair            (mem_repair),
      .repair_unrepairable   (repair_unrepairable),
      .node_regs_irq         (node_regs_irq)
  );

  // isolation clamps, zero while partition_on is low
  enf_node_iso u_iso (
      .partition_on          (partition_on),
      .part_flags            (part_flags),
      .part_groups           (part_groups),
      .part_return_mask      (part_return_mask),
      .part_return_data      (part_return_data),
      .part_router_page_word (part_router_page_word),
      .part_regs_page_word   (part_regs_page_word),
      .part_store_slots      (part_store_slots),
      .part_bira_verdict     (part_bira_verdict),
      .part_repair_soft      (part_repair_soft),
      .part_repair_clear     (part_repair_clear),
      .part_sched_request    (part_sched_request),
      .gated_flags           (gated_flags),
      .gated_groups          (gated_groups),
      .gated_return_mask     (gated_return_mask),
      .gated_return_data     (gated_return_data),
      .gated_router_page_word(gated_router_page_word),
      .gated_regs_page_word  (gated_regs_page_word),
      .gated_store_slots     (gated_store_slots),
      .gated_bira_verdict    (gated_bira_verdict),
      .gated_repair_soft     (gated_repair_soft),
      .gated_repair_clear    (gated_repair_clear),
      .gated_sched_request   (node_sched_request)
  );

  // switchable partition
  enf_node_part #(
      .ENABLE_COMPARE(ENABLE_COMPARE),
      .ENABLE_BIRA   (ENABLE_BIRA)
  ) u_part (
      .clk                    (clk),
      .partition_rst_n        (partition_rst_n),
      .router_partition_word  (router_partition_word),
      .router_partition_index (router_partition_index),
      .router_status_enabled  (router_status_enabled),
      .cfg_router_groups      (part_groups),
      .scan_router_return_mask(part_return_mask),
      .scan_router_return_data(part_return_data),
      .router_status_page     (router_status_page),
      .router_status_select   (router_status_select),
      .regs_status_page       (regs_status_page),
      .regs_status_word       (regs_status_word),
      .regs_status_stage      (regs_status_stage),
      .status_node_flags      (part_flags),
      .status_router_page_word(part_router_page_word),
      .status_regs_page_word  (part_regs_page_word),
      .regs_cfg_stage         (regs_cfg_stage),
      .regs_cfg_commit        (regs_cfg_commit),
      .regs_action_req        (regs_action_req),
      .regs_store_remove      (regs_store_remove),
      .repair_bira_applied    (mem_repair),
      .repair_unrepairable    (repair_unrepairable),
      .store_repair_slots     (part_store_slots),
      .bira_repair_verdict    (part_bira_verdict),
      .action_repair_soft     (part_repair_soft),
      .action_repair_clear    (part_repair_clear),
      .node_sched_request     (part_sched_request),
      .sched_node_grant       (sched_node_grant),
      .scan_si                (scan_si),
      .scan_so                (scan_so),
      .scan_en                (scan_en),
      .cg_en                  (cg_en),
      .mem_req                (mem_req),
      .mem_rdata              (mem_rdata),
      .mem_desc               (mem_desc)
  );

endmodule

module enf_node_iso
  import enf_pkg::*;
  import enf_node_pkg::*;
(
    input logic partition_on,

    // partition outputs
    input enf_part_flags_t                    part_flags,
    input logic              [GroupCount-1:0] part_groups,
    input logic              [ WordWidth-1:0] part_return_mask,
    input logic              [ WordWidth-1:0] part_return_data,
    input logic              [ WordWidth-1:0] part_router_page_word,
    input logic              [ WordWidth-1:0] part_regs_page_word,
    input enf_repair_reg_t   [MemPerNode-1:0] part_store_slots,
    input enf_bira_verdict_t [ LaneCount-1:0] part_bira_verdict,
    input logic                               part_repair_soft,
    input logic                               part_repair_clear,
    input logic              [           2:0] part_sched_request,

    // the same, zero while partition_on is low
    output enf_part_flags_t                    gated_flags,
    output logic              [GroupCount-1:0] gated_groups,
    output logic              [ WordWidth-1:0] gated_return_mask,
    output logic              [ WordWidth-1:0] gated_return_data,
    output logic              [ WordWidth-1:0] gated_router_page_word,
    output logic              [ WordWidth-1:0] gated_regs_page_word,
    output enf_repair_reg_t   [MemPerNode-1:0] gated_store_slots,
    output enf_bira_verdict_t [ LaneCount-1:0] gated_bira_verdict,
    output logic                               gated_repair_soft,
    output logic                               gated_repair_clear,
    output logic              [           2:0] gated_sched_request
);

  always_comb begin
    gated_flags            = partition_on ? part_flags : '0;
    gated_groups           = partition_on ? part_groups : '0;
    gated_return_mask      = partition_on ? part_return_mask : '0;
    gated_return_data      = partition_on ? part_return_data : '0;
    gated_router_page_word = partition_on ? part_router_page_word : '0;
    gated_regs_page_word   = partition_on ? part_regs_page_word : '0;
    gated_store_slots      = partition_on ? part_store_slots : '0;
    gated_bira_verdict     = partition_on ? part_bira_verdict : '0;
    gated_repair_soft      = partition_on && part_repair_soft;
    gated_repair_clear     = partition_on && part_repair_clear;
    gated_sched_request    = partition_on ? part_sched_request : '0;
  end

endmodule

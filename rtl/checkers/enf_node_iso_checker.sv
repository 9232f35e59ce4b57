module enf_node_iso_checker
  import enf_pkg::*;
  import enf_node_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic partition_rst_n,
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

    // the same after the clamps
    input enf_part_flags_t                    gated_flags,
    input logic              [GroupCount-1:0] gated_groups,
    input logic              [ WordWidth-1:0] gated_return_mask,
    input logic              [ WordWidth-1:0] gated_return_data,
    input logic              [ WordWidth-1:0] gated_router_page_word,
    input logic              [ WordWidth-1:0] gated_regs_page_word,
    input enf_repair_reg_t   [MemPerNode-1:0] gated_store_slots,
    input enf_bira_verdict_t [ LaneCount-1:0] gated_bira_verdict,
    input logic                               gated_repair_soft,
    input logic                               gated_repair_clear,
    input logic              [           2:0] gated_sched_request
);

  // properties sample the resets synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;
  logic part_active;
  logic gated_active;
  logic partition_on_q;
  logic clamp_closed_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  // the properties hold in reset as well, so only the first reset gates them
  default disable iff (!reset_seen);

  assign part_active = part_flags != '0 || part_groups != '0 || part_return_mask != '0 ||
      part_return_data != '0 || part_router_page_word != '0 || part_regs_page_word != '0 ||
      part_store_slots != '0 || part_bira_verdict != '0 || part_repair_soft ||
      part_repair_clear || part_sched_request != '0;

  assign gated_active = gated_flags != '0 || gated_groups != '0 || gated_return_mask != '0 ||
      gated_return_data != '0 || gated_router_page_word != '0 || gated_regs_page_word != '0 ||
      gated_store_slots != '0 || gated_bira_verdict != '0 || gated_repair_soft ||
      gated_repair_clear || gated_sched_request != '0;

  // clamp closed since the core reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partition_on_q <= 1'b0;
      clamp_closed_q <= 1'b0;
    end else begin
      partition_on_q <= partition_on;
      if (partition_on_q && !partition_on) begin
        clamp_closed_q <= 1'b1;
      end
    end
  end

  // a partition output that is not zero when the clamp opens is an edge into the always-on part
  a_part_zero_in_reset :
  assert property (!partition_rst_n |-> !part_active);

  a_part_zero_at_open :
  assert property ($rose(partition_on) |-> !part_active);

  a_gated_zero_while_off :
  assert property (!partition_on |-> !gated_active);

  c_clamp_reopened_active :
  cover property (clamp_closed_q && partition_on && gated_active);

  /* verilator lint_on SYNCASYNCNET */

endmodule

// the isolation has no clock and the top images link the node through a library wrapper of the
// same name as enf_node, so the checker binds here and takes the clock and resets of the node by
// upward name
bind enf_node_iso enf_node_iso_checker u_enf_node_iso_checker (
    .clk                   (enf_node.clk),
    .rst_n                 (enf_node.rst_n),
    .partition_rst_n       (enf_node.partition_rst_n),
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
    .gated_sched_request   (gated_sched_request)
);

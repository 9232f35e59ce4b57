module enf_repair_regs_checker
  import enf_pkg::*;
  import enf_bira_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    // the slot address and enable are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_slot_merge_t                    regs_repair_merge,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               regs_repair_clear_fused,
    input logic                               action_repair_soft,
    input logic                               action_repair_clear,
    input enf_repair_state_t [MemPerNode-1:0] repair_state,
    input logic              [MemPerNode-1:0] repair_unrepairable
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;
  logic unfused_left;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  always_comb begin
    unfused_left = 1'b0;
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      unfused_left = unfused_left ||
          (slot_enables(repair_state[memory].slots) & ~repair_state[memory].fused) != '0;
    end
  end

  // action 2 leaves fused slots only
  a_clear_leaves_fused :
  assert property (action_repair_clear && !regs_repair_merge.valid && !action_repair_soft |=>
                   !unfused_left);

  for (genvar memory = 0; memory < MemPerNode; memory++) begin : g_memory
    // flags fall only by action 2
    a_flag_clear_by_action :
    assert property ($fell(repair_unrepairable[memory]) |-> $past(action_repair_clear));

    for (genvar slot = 0; slot < RepairSlots; slot++) begin : g_slot
      // a fused bit comes only from a merge that carries it
      a_fused_from_merge :
      assert property ($rose(
          repair_state[memory].fused[slot]
      ) |-> $past(
          regs_repair_merge.valid && regs_repair_merge.memory == memory &&
          regs_repair_merge.slot == slot && regs_repair_merge.fused
      ));

      // the fuse clear empties every fused slot
      a_clear_fused :
      assert property (regs_repair_clear_fused && repair_state[memory].fused[slot] &&
                       !(regs_repair_merge.valid && regs_repair_merge.memory == memory &&
                         regs_repair_merge.slot == slot) |=>
                       !repair_state[memory].fused[slot]);
    end
  end

  c_fused_merge :
  cover property (regs_repair_merge.valid && regs_repair_merge.fused);

  c_unrepairable_set :
  cover property ((repair_unrepairable & ~$past(repair_unrepairable)) != '0);

  c_soft_repair :
  cover property (action_repair_soft);

  c_fused_clear :
  cover property (regs_repair_clear_fused);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_repair_regs enf_repair_regs_checker u_enf_repair_regs_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_repair_merge      (regs_repair_merge),
    .regs_repair_clear_fused(regs_repair_clear_fused),
    .action_repair_soft     (action_repair_soft),
    .action_repair_clear    (action_repair_clear),
    .repair_state           (repair_state),
    .repair_unrepairable    (repair_unrepairable)
);

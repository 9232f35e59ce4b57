module enf_repair_regs
  import enf_pkg::*;
  import enf_bira_pkg::*;
  import enf_node_pkg::*;
#(
    parameter bit ENABLE_BIRA = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // slot writes
    input enf_slot_merge_t regs_repair_merge,
    input logic            regs_repair_clear_fused,

    // repair actions from the partition
    input logic                             action_repair_soft,
    input enf_repair_reg_t [MemPerNode-1:0] store_repair_slots,
    input logic                             action_repair_clear,

    input enf_bira_verdict_t [LaneCount-1:0] bira_repair_verdict,

    output enf_repair_reg_t   [MemPerNode-1:0] mem_repair,
    output enf_repair_state_t [MemPerNode-1:0] repair_state,
    output logic              [MemPerNode-1:0] repair_unrepairable
);

  enf_repair_state_t [MemPerNode-1:0] state_q;
  enf_repair_state_t [MemPerNode-1:0] state_d;
  logic              [MemPerNode-1:0] state_update;
  logic              [MemPerNode-1:0] unrepairable_set;
  logic              [MemPerNode-1:0] unrepairable_q;

  // slot writes in order: action 2, fused clear, merge, soft repair
  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      state_d[memory] = state_q[memory];
      state_update[memory] = action_repair_clear || regs_repair_clear_fused;

      for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
        if (action_repair_clear && slot_enable(
                state_d[memory].slots, slot
            ) && !state_d[memory].fused[slot]) begin
          state_d[memory].slots = slot_write(state_d[memory].slots, slot, 1'b0, '0);
        end
        if (regs_repair_clear_fused && state_d[memory].fused[slot]) begin
          state_d[memory].slots = slot_write(state_d[memory].slots, slot, 1'b0, '0);
          state_d[memory].fused[slot] = 1'b0;
        end
      end

      if (regs_repair_merge.valid && regs_repair_merge.memory == MemIdWidth'(memory)) begin
        state_d[memory].slots = slot_write(
          state_d[memory].slots,
          int'(regs_repair_merge.slot),
          regs_repair_merge.enable,
          regs_repair_merge.address
        );
        state_d[memory].fused[regs_repair_merge.slot] = regs_repair_merge.fused;
        state_update[memory] = 1'b1;
      end

      if (action_repair_soft && !unrepairable_q[memory]) begin
        for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
          if (slot_enable(store_repair_slots[memory], slot)) begin
            state_d[memory].slots = slot_write(state_d[memory].slots, slot, 1'b1,
                                               slot_address(store_repair_slots[memory], slot));
            state_d[memory].fused[slot] = 1'b0;
          end
        end
        state_update[memory] = 1'b1;
      end
    end
  end

  for (genvar memory = 0; memory < MemPerNode; memory++) begin : g_register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[memory] <= '0;
      end else if (state_update[memory]) begin
        state_q[memory] <= state_d[memory];
      end
    end
  end

  // unrepairable flags, a new flag wins over a clear in the same cycle
  always_comb begin
    unrepairable_set = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (bira_repair_verdict[lane].valid && bira_repair_verdict[lane].failed &&
          !bira_repair_verdict[lane].repairable) begin
        unrepairable_set[bira_repair_verdict[lane].memory] = 1'b1;
      end
    end
  end

  if (ENABLE_BIRA) begin : g_flags
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unrepairable_q <= '0;
      end else if (action_repair_clear || unrepairable_set != '0) begin
        unrepairable_q <= (action_repair_clear ? '0 : unrepairable_q) | unrepairable_set;
      end
    end
  end else begin : g_no_flags
    // without analysis no result arrives
    /* verilator lint_off UNUSEDSIGNAL */
    logic results_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign results_unused = ^unrepairable_set;
    assign unrepairable_q = '0;
  end

  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      mem_repair[memory] = state_q[memory].slots;
    end
  end

  assign repair_state = state_q;
  assign repair_unrepairable = unrepairable_q;

endmodule

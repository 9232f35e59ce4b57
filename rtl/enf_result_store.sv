module enf_result_store
  import enf_pkg::*;
  import enf_bira_pkg::*;
#(
    parameter bit ENABLE_BIRA = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input enf_bira_result_t [LaneCount-1:0] bira_store_result,

    // removals
    input logic              action_store_soft,
    input logic              action_store_clear,
    input enf_store_remove_t regs_store_remove,

    input logic [MemPerNode-1:0] repair_store_unrepairable,

    output enf_store_entry_t [MemPerNode-1:0] store_entries
);

  if (ENABLE_BIRA) begin : g_store
    enf_store_entry_t [MemPerNode-1:0] entry_q;
    enf_store_entry_t [MemPerNode-1:0] entry_d;
    logic             [MemPerNode-1:0] entry_update;
    enf_bira_result_t [MemPerNode-1:0] memory_result;

    // lanes test different memories, so at most one result per memory is merged in a cycle
    always_comb begin
      for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
        memory_result[memory] = '0;
        for (int unsigned lane = 0; lane < LaneCount; lane++) begin
          if (bira_store_result[lane].valid &&
              bira_store_result[lane].memory == MemIdWidth'(memory)) begin
            memory_result[memory] = memory_result[memory] | bira_store_result[lane];
          end
        end
      end
    end

    // removals act on the entry as it was, and a result in the same cycle adds after them
    always_comb begin
      for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
        entry_d[memory] = entry_q[memory];
        entry_update[memory] = action_store_clear;

        if (action_store_clear) begin
          entry_d[memory] = '0;
        end

        if (action_store_soft && !repair_store_unrepairable[memory]) begin
          entry_d[memory].slots = '0;
          entry_update[memory]  = 1'b1;
        end

        if (regs_store_remove.valid && regs_store_remove.memory == MemIdWidth'(memory)) begin
          for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
            if (regs_store_remove.mask[slot]) begin
              entry_d[memory].slots = slot_write(entry_d[memory].slots, slot, 1'b0, '0);
            end
          end
          entry_update[memory] = 1'b1;
        end

        if (memory_result[memory].valid) begin
          entry_d[memory].repairable = memory_result[memory].failed &&
              memory_result[memory].repairable;
          for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
            if (entry_d[memory].repairable && slot_enable(memory_result[memory].slots, slot)) begin
              entry_d[memory].slots = slot_write(entry_d[memory].slots, slot, 1'b1,
                                                 slot_address(memory_result[memory].slots, slot));
            end
          end
          entry_update[memory] = 1'b1;
        end
      end
    end

    for (genvar memory = 0; memory < MemPerNode; memory++) begin : g_entry
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q[memory] <= '0;
        end else if (entry_update[memory]) begin
          entry_q[memory] <= entry_d[memory];
        end
      end
    end

    assign store_entries = entry_q;

  end else begin : g_no_store
    // without analysis the store is empty and its inputs are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic inputs_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign inputs_unused = ^{
        clk,
        rst_n,
        bira_store_result,
        action_store_soft,
        action_store_clear,
        regs_store_remove,
        repair_store_unrepairable
    };
    assign store_entries = '0;
  end

endmodule

module enf_result_store_checker
  import enf_pkg::*;
  import enf_bira_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input enf_bira_result_t  [ LaneCount-1:0] bira_store_result,
    input logic                               action_store_soft,
    input logic                               action_store_clear,
    // only the memory of a removal is read
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_store_remove_t                  regs_store_remove,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [MemPerNode-1:0] repair_store_unrepairable,
    input enf_store_entry_t  [MemPerNode-1:0] store_entries
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // a new slot never lands on a pending one, and one memory has one result at a time
  always @(posedge clk) begin
    if (rst_n && reset_seen) begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (bira_store_result[lane].valid) begin
          a_new_slot_not_pending :
          assert ((slot_enables(
              bira_store_result[lane].slots
          ) & slot_enables(
              store_entries[bira_store_result[lane].memory].slots
          )) == '0)
          else $error("memory %0d: new slots on pending slots", bira_store_result[lane].memory);

          for (int unsigned other = lane + 1; other < LaneCount; other++) begin
            a_one_result_per_memory :
            assert (!bira_store_result[other].valid ||
                    bira_store_result[other].memory != bira_store_result[lane].memory)
            else
              $error(
                  "lanes %0d and %0d report memory %0d at once",
                  lane,
                  other,
                  bira_store_result[lane].memory
              );
          end
        end
      end
    end
  end

  // action 2 empties the store
  a_clear_empties :
  assert property (action_store_clear && !(|{bira_store_result[0].valid,
                                             bira_store_result[1].valid,
                                             bira_store_result[2].valid,
                                             bira_store_result[3].valid}) |=>
                   store_entries == '0);

  // soft repair leaves only the slots of flagged memories
  for (genvar memory = 0; memory < MemPerNode; memory++) begin : g_memory
    a_soft_empties :
    assert property (action_store_soft && !repair_store_unrepairable[memory] &&
                     !(regs_store_remove.valid && regs_store_remove.memory == memory) |=>
                     store_entries[memory].slots == '0 || $past(
        bira_store_result[0].valid || bira_store_result[1].valid ||
                         bira_store_result[2].valid || bira_store_result[3].valid
    ));
  end

  c_store_remove :
  cover property (regs_store_remove.valid);

  c_store_clear :
  cover property (action_store_clear);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_result_store enf_result_store_checker u_enf_result_store_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .bira_store_result        (bira_store_result),
    .action_store_soft        (action_store_soft),
    .action_store_clear       (action_store_clear),
    .regs_store_remove        (regs_store_remove),
    .repair_store_unrepairable(repair_store_unrepairable),
    .store_entries            (store_entries)
);

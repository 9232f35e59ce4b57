module enf_bira_checker
  import enf_pkg::*;
  import enf_bira_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input enf_repair_reg_t  [MemPerNode-1:0] repair_bira_applied,
    input enf_repair_reg_t  [MemPerNode-1:0] store_bira_pending,
    input enf_lane_event_t                   mbist_bira_start,
    input enf_mem_fail_t                     mbist_bira_fail,
    input enf_lane_event_t                   mbist_bira_done,
    input logic                              mbist_bira_abort,
    input enf_bira_result_t                  bira_store_result,
    input logic                              bira_mbist_idle
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  typedef struct {
    logic [MemIdWidth-1:0]  memory;
    logic [RepairSlots-1:0] free;
    enf_repair_reg_t        applied;
    enf_repair_reg_t        pending;
    enf_mem_fail_t          records[$];
    longint unsigned        done_cycle;
  } test_t;

  logic                             reset_seen;
  longint unsigned                  cycle;
  bit                               tracking;
  test_t                            current;
  test_t                            flight          [$];
  test_t                            result_test;
  logic                             done_tracked;
  logic            [MemIdWidth-1:0] tested_memory_q;
  // only the row slots are read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_repair_reg_t                  tested_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // a new slot that an enabled register slot above it overrides for its address
  function automatic bit slot_overridden(input test_t test, input enf_repair_reg_t slots,
                                         input int unsigned slot);
    int unsigned last;
    last = slot <= Row1Slot ? Row1Slot : Column1Slot;
    for (int unsigned upper = slot + 1; upper <= last; upper++) begin
      if (slot_enable(
              test.applied, upper
          ) && slot_address(
              test.applied, upper
          ) == slot_address(
              slots, slot
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // pending slots cover as they are, new slots only where they win for their address
  function automatic bit address_covered(input test_t test, input enf_repair_reg_t slots,
                                         input int unsigned first, input int unsigned last,
                                         input logic [RowWidth-1:0] address);
    for (int unsigned slot = first; slot <= last; slot++) begin
      if (slot_enable(test.pending, slot) && slot_address(test.pending, slot) == address) begin
        return 1'b1;
      end
      if (slot_enable(
              slots, slot
          ) && slot_address(
              slots, slot
          ) == address && !slot_overridden(
              test, slots, slot
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit row_covered(input test_t test, input enf_repair_reg_t slots,
                                     input logic [RowWidth-1:0] row);
    return address_covered(test, slots, Row0Slot, Row1Slot, row);
  endfunction

  function automatic bit column_covered(input test_t test, input enf_repair_reg_t slots,
                                        input logic [ColumnWidth-1:0] column);
    return address_covered(test, slots, Column0Slot, Column1Slot, RowWidth'(column));
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit record_covered(input test_t test, input enf_repair_reg_t slots,
                                        input enf_mem_fail_t record);
    if (row_covered(test, slots, record.row)) begin
      return 1'b1;
    end
    if (record.multi) begin
      return 1'b0;
    end
    return (!record.column0_valid || column_covered(
        test, slots, record.column0
    )) && (!record.column1_valid || column_covered(
        test, slots, record.column1
    ));
  endfunction

  // records of each test and the result it ends with, the open test is kept in order at the edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle    <= 0;
      tracking <= 1'b0;
      flight.delete();
    end else if (reset_seen) begin
      cycle <= cycle + 1;

      if (mbist_bira_start.valid) begin
        current.memory  = mbist_bira_start.memory;
        current.applied = repair_bira_applied[mbist_bira_start.memory];
        current.pending = store_bira_pending[mbist_bira_start.memory];
        current.records.delete();
        for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
          current.free[slot] = !slot_enable(repair_bira_applied[mbist_bira_start.memory], slot) &&
              !slot_enable(store_bira_pending[mbist_bira_start.memory], slot);
        end
        tracking <= 1'b1;
      end else if (mbist_bira_abort && !mbist_bira_done.valid) begin
        tracking <= 1'b0;
      end

      if ((tracking || mbist_bira_start.valid) && !(mbist_bira_abort && !mbist_bira_done.valid) &&
          mbist_bira_fail.valid) begin
        current.records.push_back(mbist_bira_fail);
      end

      if (mbist_bira_done.valid && (tracking || mbist_bira_start.valid)) begin
        a_done_memory :
        assert (mbist_bira_done.memory == current.memory)
        else
          $error(
              "done for memory %0d while memory %0d is tested",
              mbist_bira_done.memory,
              current.memory
          );
        current.done_cycle = cycle;
        flight.push_back(current);
        tracking <= 1'b0;
      end

      if (bira_store_result.valid) begin
        a_result_expected :
        assert (flight.size() != 0)
        else $error("result without a completed test");
        if (flight.size() != 0) begin
          result_test = flight.pop_front();

          a_result_latency :
          assert (cycle == result_test.done_cycle + longint'(ResultLatency))
          else $error("result %0d cycles after done", cycle - result_test.done_cycle);

          a_result_memory :
          assert (bira_store_result.memory == result_test.memory)
          else
            $error(
                "result for memory %0d, tested %0d", bira_store_result.memory, result_test.memory
            );

          a_result_failed :
          assert (bira_store_result.failed == (result_test.records.size() != 0))
          else
            $error(
                "failed %0b with %0d records", bira_store_result.failed, result_test.records.size()
            );

          a_unrepairable_empty :
          assert (bira_store_result.repairable || bira_store_result.slots == '0)
          else $error("slots reported without a repairable result");

          // new slots only on spares that were free at the start, so none is taken twice
          a_new_slots_free :
          assert ((slot_enables(bira_store_result.slots) & ~result_test.free) == '0)
          else
            $error(
                "memory %0d: new slots %b, free %b",
                result_test.memory,
                slot_enables(
                    bira_store_result.slots
                ),
                result_test.free
            );

          for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
            a_new_slot_wins :
            assert (!slot_enable(
                bira_store_result.slots, slot
            ) || !slot_overridden(
                result_test, bira_store_result.slots, slot
            ))
            else
              $error(
                  "memory %0d: new slot %0d loses to an enabled slot of address %0d",
                  result_test.memory,
                  slot,
                  slot_address(
                      bira_store_result.slots, slot
                  )
              );
          end

          if (bira_store_result.repairable) begin
            foreach (result_test.records[index]) begin
              a_record_covered :
              assert (record_covered(
                  result_test, bira_store_result.slots, result_test.records[index]
              ))
              else
                $error(
                    "memory %0d: record row %0d columns %0d %0d not covered",
                    result_test.memory,
                    result_test.records[index].row,
                    result_test.records[index].column0,
                    result_test.records[index].column1
                );
            end
          end
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // idle only when no test and no result are in flight
  assign done_tracked = mbist_bira_done.valid && (tracking || mbist_bira_start.valid) && reset_seen;

  a_busy_after_start :
  assert property (mbist_bira_start.valid |=> !bira_mbist_idle);

  a_busy_after_done :
  assert property (done_tracked |=> !bira_mbist_idle [* ResultLatency]);

  a_result_one_cycle :
  assert property (bira_store_result.valid |=> !bira_store_result.valid);

  a_no_start_with_done :
  assert property (!(mbist_bira_start.valid && mbist_bira_done.valid));

  // memory under test, for the fails on repaired lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tested_memory_q <= '0;
    end else if (mbist_bira_start.valid) begin
      tested_memory_q <= mbist_bira_start.memory;
    end
  end

  assign tested_applied = repair_bira_applied[tested_memory_q];

  c_repairable :
  cover property (bira_store_result.valid && bira_store_result.failed && bira_store_result.repairable);

  c_unrepairable :
  cover property (bira_store_result.valid && bira_store_result.failed && !bira_store_result.repairable);

  c_abort :
  cover property (mbist_bira_abort);

  c_fail_on_repaired_row :
  cover property (mbist_bira_fail.valid && !mbist_bira_start.valid &&
    ((tested_applied.row0_enable && tested_applied.row0 == mbist_bira_fail.row) ||
       (tested_applied.row1_enable && tested_applied.row1 == mbist_bira_fail.row)));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_bira enf_bira_checker u_enf_bira_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .repair_bira_applied(repair_bira_applied),
    .store_bira_pending (store_bira_pending),
    .mbist_bira_start   (mbist_bira_start),
    .mbist_bira_fail    (mbist_bira_fail),
    .mbist_bira_done    (mbist_bira_done),
    .mbist_bira_abort   (mbist_bira_abort),
    .bira_store_result  (bira_store_result),
    .bira_mbist_idle    (bira_mbist_idle)
);

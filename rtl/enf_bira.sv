module enf_bira
  import enf_pkg::*;
  import enf_bira_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slots of every memory when its test starts
    input enf_repair_reg_t [MemPerNode-1:0] repair_bira_applied,
    input enf_repair_reg_t [MemPerNode-1:0] store_bira_pending,

    // memory test of the lane
    input enf_lane_event_t mbist_bira_start,
    input enf_mem_fail_t   mbist_bira_fail,
    // a done belongs to the memory that started last
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_lane_event_t mbist_bira_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            mbist_bira_abort,

    output enf_bira_result_t bira_store_result,
    output logic             bira_mbist_idle
);

  enf_repair_reg_t start_applied;
  enf_repair_reg_t start_pending;
  enf_bira_test_t  start_test;
  logic            abort;

  logic            fail_valid_q;
  enf_mem_fail_t   fail_q;
  enf_mem_fail_t   fail;
  logic            done_q;

  enf_bira_test_t  test_q;
  enf_bira_test_t  step_test;
  logic            test_update;
  logic            snapshot_valid;
  logic            alloc_busy;

  // slots taken when the test starts
  assign start_applied = repair_bira_applied[mbist_bira_start.memory];
  assign start_pending = store_bira_pending[mbist_bira_start.memory];

  always_comb begin
    start_test        = '0;
    start_test.active = 1'b1;
    start_test.memory = mbist_bira_start.memory;
    for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
      start_test.spares[slot].free = !slot_enable(start_applied, slot) &&
          !slot_enable(start_pending, slot);
      start_test.spares[slot].covers = slot_enable(start_pending, slot);
      start_test.spares[slot].address = slot_enable(start_pending, slot) ?
          slot_address(start_pending, slot) : '0;
    end

    // a new repair below an enabled slot of the same address loses to it. an enabled lower slot
    // leaves at most the upper one free, so only an enabled upper slot bars its address.
    start_test.barred_row.valid = slot_enable(start_applied, Row1Slot);
    start_test.barred_row.address = slot_enable(start_applied, Row1Slot) ?
        slot_address(start_applied, Row1Slot) : '0;
    start_test.barred_column.valid = slot_enable(start_applied, Column1Slot);
    start_test.barred_column.address = slot_enable(start_applied, Column1Slot) ?
        slot_address(start_applied, Column1Slot) : '0;
  end

  // a memory whose done pulse has arrived has completed, so only its successor is stopped
  assign abort = mbist_bira_abort && !mbist_bira_done.valid;

  // fail records and done, one stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_q <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      fail_valid_q <= mbist_bira_fail.valid && !abort;
      done_q       <= mbist_bira_done.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= '0;
    end else if (mbist_bira_fail.valid) begin
      fail_q <= mbist_bira_fail;
    end
  end

  always_comb begin
    fail       = fail_q;
    fail.valid = fail_valid_q;
  end

  // record handling
  enf_bira_step u_step (
      .state_step_test (test_q),
      .fail_step_record(fail),
      .step_state_test (step_test)
  );

  assign test_update = mbist_bira_start.valid || abort || done_q || fail_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_q <= '0;
    end else if (test_update) begin
      if (mbist_bira_start.valid) begin
        test_q <= start_test;
      end else if (abort || done_q) begin
        test_q <= '0;
      end else begin
        test_q <= step_test;
      end
    end
  end

  // final allocation
  assign snapshot_valid = done_q && test_q.active;

  enf_bira_alloc u_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .step_alloc_valid  (snapshot_valid),
      .step_alloc_test   (step_test),
      .alloc_store_result(bira_store_result),
      .alloc_state_busy  (alloc_busy)
  );

  assign bira_mbist_idle = !test_q.active && !done_q && !alloc_busy;

endmodule

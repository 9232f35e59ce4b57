module enf_mem_fail_log_checker
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    // only the valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_mem_log_entry_t [     LaneCount-1:0] collar_log_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    repair_mbist_clear,
    input logic               [ LogCountWidth-1:0] log_count,
    input logic               [SaturatedWidth-1:0] log_overflow
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned OverflowLimit = (1 << SaturatedWidth) - 1;

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  logic                             running_q;
  logic                             previous_clear_q;
  logic        [ LogCountWidth-1:0] previous_count_q;
  logic        [SaturatedWidth-1:0] previous_overflow_q;
  int unsigned                      record_count;
  int unsigned                      previous_records_q;
  int unsigned                      offered;
  int unsigned                      expected_count;
  int unsigned                      expected_overflow;

  always_comb begin
    record_count = 0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      record_count += int'(collar_log_entry[lane].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q           <= 1'b0;
      previous_clear_q    <= 1'b0;
      previous_count_q    <= '0;
      previous_overflow_q <= '0;
      previous_records_q  <= 0;
    end else begin
      running_q           <= 1'b1;
      previous_clear_q    <= repair_mbist_clear;
      previous_count_q    <= log_count;
      previous_overflow_q <= log_overflow;
      previous_records_q  <= record_count;
    end
  end

  // reference count and overflow
  always_comb begin
    offered = int'(previous_count_q) + previous_records_q;
    expected_count = offered > MemLogDepth ? MemLogDepth : offered;
    expected_overflow = int'(previous_overflow_q) + offered - expected_count;
    if (expected_overflow > OverflowLimit) begin
      expected_overflow = OverflowLimit;
    end
  end

  // bounds
  a_count_bound :
  assert property (int'(log_count) <= MemLogDepth);

  a_overflow_held_at_limit :
  assert property (running_q && !previous_clear_q && int'(previous_overflow_q) == OverflowLimit
      |-> int'(log_overflow) == OverflowLimit);

  a_overflow_never_falls :
  assert property (running_q && !previous_clear_q |-> log_overflow >= previous_overflow_q);

  // every record is either logged or counted
  a_count_step :
  assert property (running_q && !previous_clear_q |-> int'(log_count) == expected_count);

  a_overflow_step :
  assert property (running_q && !previous_clear_q |-> int'(log_overflow) == expected_overflow);

  a_clear :
  assert property (running_q && previous_clear_q |-> log_count == '0 && log_overflow == '0);

  c_overflow_limit :
  cover property (int'(log_overflow) == OverflowLimit);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_mem_fail_log enf_mem_fail_log_checker u_enf_mem_fail_log_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .collar_log_entry  (collar_log_entry),
    .repair_mbist_clear(repair_mbist_clear),
    .log_count         (log_count),
    .log_overflow      (log_overflow)
);

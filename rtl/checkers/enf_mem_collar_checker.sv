module enf_mem_collar_checker
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              session_lane_stop,
    // only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_collar_check_t march_collar_check,
    input enf_mem_fail_t     collar_bira_fail,
    input enf_lane_done_t    collar_lane_done
    /* verilator lint_on UNUSEDSIGNAL */
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned RecordDelay = CollarLatency + 1;

  logic reset_seen;
  logic [RecordDelay:0] stop_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_seen <= '0;
    end else begin
      stop_seen <= {stop_seen[RecordDelay-1:0], session_lane_stop};
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen || session_lane_stop || stop_seen != '0);

  // a record leaves the collar a fixed time after its read reached the memory
  a_record_latency :
  assert property (collar_bira_fail.valid |-> $past(march_collar_check.read, RecordDelay));

  a_record_columns :
  assert property (collar_bira_fail.valid |-> collar_bira_fail.column0_valid &&
      (!collar_bira_fail.column1_valid || collar_bira_fail.column1 > collar_bira_fail.column0) &&
      (!collar_bira_fail.multi || collar_bira_fail.column1_valid));

  // done follows the record of the last operation
  a_done_latency :
  assert property (march_collar_check.last |-> ##(RecordDelay+1) collar_lane_done.valid);

  a_done_after_last :
  assert property (collar_lane_done.valid |-> $past(march_collar_check.last, RecordDelay + 1));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_mem_collar enf_mem_collar_checker u_enf_mem_collar_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .session_lane_stop (session_lane_stop),
    .march_collar_check(march_collar_check),
    .collar_bira_fail  (collar_bira_fail),
    .collar_lane_done  (collar_lane_done)
);

module enf_fail_log_checker
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic [LogCountWidth-1:0] claimed_q,
    input logic [LogCountWidth-1:0] write_index_q,
    input logic [LogCountWidth-1:0] visible_q,
    input logic                     work_write,
    input logic                     push_valid,
    input logic                     push_ready
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [LogCountWidth-1:0] Depth = LogCountWidth'(ScanLogDepth);

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // the log never holds more than its depth
  a_claims_bounded :
  assert property (claimed_q <= Depth);

  a_writes_bounded :
  assert property (write_index_q <= claimed_q);

  a_write_in_range :
  assert property (work_write |-> write_index_q < Depth);

  a_visible_bounded :
  assert property (visible_q <= write_index_q);

  // the queue is sized so that a claim never waits
  a_queue_never_full :
  assert property (push_valid |-> push_ready);

  c_log_full :
  cover property (32'(visible_q) == ScanLogDepth);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_fail_log enf_fail_log_checker u_enf_fail_log_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .claimed_q    (claimed_q),
    .write_index_q(write_index_q),
    .visible_q    (visible_q),
    .work_write   (work_write),
    .push_valid   (push_valid),
    .push_ready   (push_ready)
);

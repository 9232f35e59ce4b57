module enf_node_checker
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              action_results_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_node_flags_t   partition_status_flags,
    input enf_scan_results_t gated_scan_results,
    input enf_mbist_status_t gated_mbist_status
    /* verilator lint_on UNUSEDSIGNAL */
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;
  logic flags_clear;
  logic scan_clear;
  logic mbist_clear;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // every field that a clear of the results covers
  assign flags_clear = !partition_status_flags.scan_fail &&
      !partition_status_flags.invalid_pattern && !partition_status_flags.unobserved_pattern &&
      !partition_status_flags.capture_overrun && !partition_status_flags.fail_log_overflow &&
      !partition_status_flags.stream_error && !partition_status_flags.mbist_done &&
      !partition_status_flags.mbist_fail;

  assign scan_clear = gated_scan_results.sticky == '0 && gated_scan_results.log_count == '0 &&
      gated_scan_results.log_overflow == '0 && gated_scan_results.invalid_count == '0 &&
      gated_scan_results.unobserved_count == '0;

  assign mbist_clear = gated_mbist_status.tested == '0 && gated_mbist_status.failed == '0 &&
      gated_mbist_status.log_count == '0 && gated_mbist_status.log_overflow == '0;

  // the clear is one event, seen in the same cycle on every field it covers
  a_results_clear_flags :
  assert property (action_results_clear |=> flags_clear);

  a_results_clear_scan :
  assert property (action_results_clear |=> scan_clear);

  a_results_clear_mbist :
  assert property (action_results_clear |=> mbist_clear);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_node enf_node_checker u_enf_node_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .action_results_clear  (action_results_clear),
    .partition_status_flags(partition_status_flags),
    .gated_scan_results    (gated_scan_results),
    .gated_mbist_status    (gated_mbist_status)
);

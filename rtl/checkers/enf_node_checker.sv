module enf_node_checker
  import enf_pkg::*;
  import enf_scan_pkg::*;
  import enf_node_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              action_results_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_part_flags_t   status_node_flags,
    input enf_scan_results_t scan_status_results,
    input enf_mbist_status_t mbist_status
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
  assign flags_clear = !status_node_flags.scan_fail &&
      !status_node_flags.invalid_pattern && !status_node_flags.unobserved_pattern &&
      !status_node_flags.capture_overrun && !status_node_flags.fail_log_overflow &&
      !status_node_flags.stream_error && !status_node_flags.mbist_done &&
      !status_node_flags.mbist_fail;

  assign scan_clear = scan_status_results.sticky == '0 && scan_status_results.log_count == '0 &&
      scan_status_results.log_overflow == '0 && scan_status_results.invalid_count == '0 &&
      scan_status_results.unobserved_count == '0;

  assign mbist_clear = mbist_status.tested == '0 && mbist_status.failed == '0 &&
      mbist_status.log_count == '0 && mbist_status.log_overflow == '0;

  // the clear is one event, seen in the same cycle on every field it covers
  a_results_clear_flags :
  assert property (action_results_clear |=> flags_clear);

  a_results_clear_scan :
  assert property (action_results_clear |=> scan_clear);

  a_results_clear_mbist :
  assert property (action_results_clear |=> mbist_clear);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_node_part enf_node_checker u_enf_node_checker (
    .clk                 (clk),
    .rst_n               (partition_rst_n),
    .action_results_clear(action_results_clear),
    .status_node_flags   (status_node_flags),
    .scan_status_results (scan_status_results),
    .mbist_status        (mbist_status)
);

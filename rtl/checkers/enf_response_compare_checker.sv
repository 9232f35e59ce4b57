module enf_response_compare_checker
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear_results,
    input enf_scan_verdict_t                  pattern_verdict,
    input enf_scan_state_t                    fail_state,
    input logic              [ChainCount-1:0] incoming,
    input logic              [ChainCount-1:0] pending_q,
    input logic              [ChainCount-1:0] sticky_q
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;
  logic [ChainCount-1:0] good_incoming;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  assign good_incoming = !fail_state.pending && fail_state.good ? incoming : '0;

  // a failed pattern leaves the sticky bits as they were
  a_bad_verdict_keeps_sticky :
  assert property (pattern_verdict.valid && !pattern_verdict.good && good_incoming == '0 &&
      !clear_results |=> $stable(
      sticky_q
  ));

  // a sticky bit is set only by a committed result
  a_sticky_from_commit :
  assert property (!clear_results |=> (sticky_q & ~$past(
      sticky_q
  ) & ~$past(
      good_incoming
  ) & ~($past(
      pattern_verdict.valid && pattern_verdict.good
  ) ? $past(
      pending_q
  ) : '0)) == '0);

  // pending bits wait only while a pattern is open
  a_pending_cleared :
  assert property (pattern_verdict.valid |=> pending_q == '0);

  c_sticky_set :
  cover property (sticky_q != '0 && $past(sticky_q) == '0);

  c_fail_discarded :
  cover property (pattern_verdict.valid && !pattern_verdict.good && pending_q != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_response_compare enf_response_compare_checker u_enf_response_compare_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear_results  (clear_results),
    .pattern_verdict(pattern_verdict),
    .fail_state     (fail_state),
    .incoming       (incoming),
    .pending_q      (pending_q),
    .sticky_q       (sticky_q)
);

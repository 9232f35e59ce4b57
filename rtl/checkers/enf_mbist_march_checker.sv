module enf_mbist_march_checker
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              session_lane_stop,
    // only some fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_lane_event_t   session_lane_start,
    input logic              run_q,
    input enf_march_step_t   step_q,
    input enf_mem_req_t      request_q,
    input enf_collar_check_t check_q
    /* verilator lint_on UNUSEDSIGNAL */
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

  default disable iff (!rst_n || !reset_seen || session_lane_stop);

  // one operation a cycle on the lane
  a_one_operation :
  assert property (!(request_q.rd_en && request_q.wr_en));

  a_request_matches_check :
  assert property (check_q.valid == (request_q.rd_en || request_q.wr_en) &&
      check_q.read == request_q.rd_en);

  // no idle cycle inside the test of one memory
  a_sequencer_no_gap :
  assert property (step_q.valid && !step_q.last |-> run_q);

  a_step_no_gap :
  assert property (step_q.valid && !step_q.last |=> step_q.valid);

  a_request_no_gap :
  assert property (check_q.valid && !check_q.last |=> check_q.valid);

  // a memory starts only on an idle lane
  a_start_idle :
  assert property (session_lane_start.valid |-> !run_q && !step_q.valid && !check_q.valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_mbist_march enf_mbist_march_checker u_enf_mbist_march_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .session_lane_stop (session_lane_stop),
    .session_lane_start(session_lane_start),
    .run_q             (run_q),
    .step_q            (step_q),
    .request_q         (request_q),
    .check_q           (check_q)
);

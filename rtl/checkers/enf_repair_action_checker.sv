module enf_repair_action_checker
  import enf_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           mbist_repair_busy,
    input logic           repair_mbist_busy,
    input logic           action_repair_soft,
    input logic           action_repair_clear,
    input logic           action_results_clear,
    input enf_cmd_error_t repair_mbist_error,
    input logic           error_dropped,
    input logic           start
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

  // refusals are never dropped
  a_error_queue_room :
  assert property (!error_dropped);

  a_error_code_defined :
  assert property (repair_mbist_error.valid |-> repair_mbist_error.code != CMD_ERR_NONE);

  // one action at a time, for exactly one cycle, never during a session
  a_one_strobe :
  assert property ($onehot0({action_repair_soft, action_repair_clear, action_results_clear}));

  a_strobe_busy :
  assert property ((action_repair_soft || action_repair_clear || action_results_clear) |->
                   repair_mbist_busy);

  a_no_start_in_session :
  assert property (mbist_repair_busy |-> !start);

  a_no_start_while_busy :
  assert property (repair_mbist_busy |-> !start);

  a_busy_one_cycle :
  assert property (repair_mbist_busy |=> !repair_mbist_busy);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_repair_action enf_repair_action_checker u_enf_repair_action_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mbist_repair_busy   (mbist_repair_busy),
    .repair_mbist_busy   (repair_mbist_busy),
    .action_repair_soft  (action_repair_soft),
    .action_repair_clear (action_repair_clear),
    .action_results_clear(action_results_clear),
    .repair_mbist_error  (repair_mbist_error),
    .error_dropped       (error_list[2].valid),
    .start               (start)
);

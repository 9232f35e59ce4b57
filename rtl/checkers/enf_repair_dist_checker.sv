module enf_repair_dist_checker
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   request_valid,
    input logic                                   answer_valid,
    input logic            [OutstandingWidth-1:0] outstanding_q,
    input logic                                   dist_fuse_read_valid,
    input logic                                   dist_fuse_program_valid,
    input enf_dist_state_e                        state_q,
    input logic                                   walk_busy,
    input logic                                   burn_done
);

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // control ring pacing
  a_every_other_cycle :
  assert property (request_valid |=> !request_valid);

  a_answer_expected :
  assert property (answer_valid |-> outstanding_q != '0 || request_valid);

  a_outstanding_bound :
  assert property (outstanding_q != '1);

  // answers keep the pacing of the accesses, which the analyze rollback relies on
  a_answers_spaced :
  assert property (answer_valid |=> !answer_valid);

  // one fuse operation at a time
  a_read_or_program :
  assert property (!(dist_fuse_read_valid && dist_fuse_program_valid));

  // the walk and the burn keep to their own states
  a_walk_in_load :
  assert property (walk_busy |-> state_q == DIST_LOAD_WALK || state_q == DIST_BURN_MERGE);

  a_burn_done_in_program :
  assert property (burn_done |-> state_q == DIST_BURN_PROGRAM);

endmodule

bind enf_repair_dist enf_repair_dist_checker u_enf_repair_dist_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .request_valid          (fuse_ctrl_req.valid),
    .answer_valid           (ctrl_fuse_resp.valid),
    .outstanding_q          (outstanding_q),
    .dist_fuse_read_valid   (dist_fuse_read_valid),
    .dist_fuse_program_valid(dist_fuse_program_valid),
    .state_q                (state_q),
    .walk_busy              (walk_busy),
    .burn_done              (burn_done)
);

module enf_cmd_queue_checker
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sched_fuse_active,
    input logic                       queue_dist_start,
    input logic [                3:0] queue_dist_command,
    input logic                       fuse_sched_hold,
    input logic [QueueLevelWidth-1:0] queue_status_level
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

  // queue level
  a_level_range :
  assert property (32'(queue_status_level) <= QueueDepth);

  a_hold_when_queued :
  assert property (queue_status_level != '0 |-> fuse_sched_hold);

  a_start_without_session :
  assert property (queue_dist_start |-> !sched_fuse_active && fuse_sched_hold);

  a_start_repair_code :
  assert property (queue_dist_start |-> queue_dist_command inside {[4'd1 : 4'd4]});

  // nothing starts while a node may still be closing its session
  a_start_after_settle :
  assert property (sched_fuse_active |=> !queue_dist_start [* 8]);

  a_start_after_done :
  assert property (queue_dist_start |=> !queue_dist_start);

  a_level_step :
  assert property (32'(queue_status_level) <= 32'($past(queue_status_level)) + 2);

endmodule

bind enf_cmd_queue enf_cmd_queue_checker u_enf_cmd_queue_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .sched_fuse_active (sched_fuse_active),
    .queue_dist_start  (queue_dist_start),
    .queue_dist_command(queue_dist_command),
    .fuse_sched_hold   (fuse_sched_hold),
    .queue_status_level(queue_status_level)
);

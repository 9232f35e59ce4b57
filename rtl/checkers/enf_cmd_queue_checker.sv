module enf_cmd_queue_checker
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input enf_ctrl_cmd_t                          ingress_fuse_command,
    input enf_command_req_t                       regs_fuse_command,
    input logic                                   sched_fuse_active,
    input logic                                   queue_dist_start,
    input logic             [   CommandWidth-1:0] queue_dist_command,
    input logic                                   dist_queue_done,
    input logic                                   fuse_sched_hold,
    input logic             [QueueLevelWidth-1:0] queue_status_level,
    input logic             [   CounterWidth-1:0] queue_regs_overflow
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // shadow queue of the arrivals
  logic        [  QueueDepth-1:0][CommandWidth-1:0] shadow_q;
  logic        [  QueueDepth-1:0][CommandWidth-1:0] shadow_d;
  int unsigned                                      shadow_level_q;
  int unsigned                                      shadow_level_d;
  int unsigned                                      level_seen;
  logic                                             running_q;
  logic                                             packet_repair;
  logic                                             write_repair;
  logic        [             1:0]                   refused;
  logic        [CounterWidth-1:0]                   overflow_q;
  logic        [  CounterWidth:0]                   overflow_sum;
  logic                                             waiting;
  logic        [             3:0]                   wait_q;

  assign packet_repair = ingress_fuse_command.valid && !ingress_fuse_command.undefined &&
      ingress_fuse_command.command inside {[CTRL_REPAIR_ANALYZE : CTRL_LOAD_BIRA]};
  assign write_repair = regs_fuse_command.valid &&
      regs_fuse_command.code inside {[CTRL_REPAIR_ANALYZE : CTRL_LOAD_BIRA]};

  always_comb begin
    shadow_d = shadow_q;
    shadow_level_d = shadow_level_q;
    level_seen = shadow_level_q;
    refused = '0;
    if (queue_dist_start && shadow_level_q != 0) begin
      for (int unsigned index = 0; index < QueueDepth - 1; index++) begin
        shadow_d[index] = shadow_q[index+1];
      end
      shadow_level_d = shadow_level_q - 1;
    end
    if (packet_repair && level_seen < QueueDepth) begin
      shadow_d[shadow_level_d] = ingress_fuse_command.command;
      shadow_level_d = shadow_level_d + 1;
      level_seen = level_seen + 1;
    end else if (packet_repair) begin
      refused = refused + 1'b1;
    end
    if (write_repair && level_seen < QueueDepth) begin
      shadow_d[shadow_level_d] = regs_fuse_command.code;
      shadow_level_d = shadow_level_d + 1;
    end else if (write_repair) begin
      refused = refused + 1'b1;
    end
  end

  assign overflow_sum = {1'b0, overflow_q} + (CounterWidth + 1)'(refused);

  // a queued command that could start, with no session and nothing running
  assign waiting = shadow_level_q != 0 && (!running_q || dist_queue_done) && !sched_fuse_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q       <= '0;
      shadow_level_q <= 0;
      running_q      <= 1'b1;
    end else begin
      shadow_q       <= shadow_d;
      shadow_level_q <= shadow_level_d;
      if (queue_dist_start || dist_queue_done) begin
        running_q <= queue_dist_start;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
      wait_q     <= '0;
    end else begin
      overflow_q <= overflow_sum[CounterWidth] ? '1 : overflow_sum[CounterWidth-1:0];
      if (!waiting) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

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

  // commands leave in arrival order, one running at a time
  a_level_tracks :
  assert property (32'(queue_status_level) == shadow_level_q);

  a_start_in_order :
  assert property (queue_dist_start |-> shadow_level_q != 0 && queue_dist_command == shadow_q[0]);

  a_one_running :
  assert property (queue_dist_start |-> !running_q || dist_queue_done);

  // a command that waits behind no running command starts nine cycles after the last grant
  a_start_within_settle :
  assert property (waiting && wait_q >= 4'd8 |-> queue_dist_start);

  // every repair command is queued or counted
  a_overflow_counted :
  assert property (queue_regs_overflow == overflow_q);

  c_start_at_done :
  cover property (queue_dist_start && dist_queue_done);

  c_overflow_at_start :
  cover property (queue_dist_start && shadow_level_q == QueueDepth && (packet_repair || write_repair));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_cmd_queue enf_cmd_queue_checker u_enf_cmd_queue_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ingress_fuse_command(ingress_fuse_command),
    .regs_fuse_command   (regs_fuse_command),
    .sched_fuse_active   (sched_fuse_active),
    .queue_dist_start    (queue_dist_start),
    .queue_dist_command  (queue_dist_command),
    .dist_queue_done     (dist_queue_done),
    .fuse_sched_hold     (fuse_sched_hold),
    .queue_status_level  (queue_status_level),
    .queue_regs_overflow (queue_regs_overflow)
);

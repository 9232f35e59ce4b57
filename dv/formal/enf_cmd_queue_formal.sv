module enf_cmd_queue_formal
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input enf_ctrl_cmd_t    ingress_fuse_command,
    input enf_command_req_t regs_fuse_command,
    input logic             sched_fuse_active,
    input logic             dist_queue_done
);

  localparam int unsigned SettleCycles = 8;
  localparam int unsigned WaitWidth = 4;
  localparam logic [CounterWidth-1:0] CounterMax = '1;

  logic                                         queue_dist_start;
  logic [   CommandWidth-1:0]                   queue_dist_command;
  logic                                         fuse_sched_hold;
  logic [QueueLevelWidth-1:0]                   queue_status_level;
  logic [   CounterWidth-1:0]                   queue_regs_undefined;
  logic [   CounterWidth-1:0]                   queue_regs_overflow;
  logic                                         queue_regs_error;

  logic                                         reset_seen;
  logic                                         checking;
  logic                                         packet_repair;
  logic                                         write_repair;
  logic [     QueueDepth-1:0][CommandWidth-1:0] model_q;
  logic [     QueueDepth-1:0][CommandWidth-1:0] model_d;
  logic [QueueLevelWidth-1:0]                   model_level_q;
  logic [QueueLevelWidth-1:0]                   model_level_d;
  logic [QueueLevelWidth-1:0]                   arrival_level;
  logic [                1:0]                   refused;
  logic                                         model_running_q;
  logic [   CounterWidth-1:0]                   model_overflow_q;
  logic [     CounterWidth:0]                   overflow_sum;
  logic [      WaitWidth-1:0]                   quiet_q;
  logic                                         waiting;
  logic [      WaitWidth-1:0]                   wait_q;

  enf_cmd_queue u_queue (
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
      .queue_regs_undefined(queue_regs_undefined),
      .queue_regs_overflow (queue_regs_overflow),
      .queue_regs_error    (queue_regs_error)
  );

  // the trace starts in reset
  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  always_comb begin
    assume (reset_seen || !rst_n);
  end

  assign checking = rst_n && reset_seen;

  // repair commands by arrival, the packet ahead of the write
  assign packet_repair = ingress_fuse_command.valid && !ingress_fuse_command.undefined &&
      ingress_fuse_command.command inside {[CTRL_REPAIR_ANALYZE : CTRL_LOAD_BIRA]};
  assign write_repair = regs_fuse_command.valid &&
      regs_fuse_command.code inside {[CTRL_REPAIR_ANALYZE : CTRL_LOAD_BIRA]};

  // reference queue, an arrival sees the level from before the start
  always_comb begin
    model_d = model_q;
    model_level_d = model_level_q;
    arrival_level = model_level_q;
    refused = '0;
    if (queue_dist_start && model_level_q != '0) begin
      for (int unsigned index = 0; index < QueueDepth - 1; index++) begin
        model_d[index] = model_q[index+1];
      end
      model_level_d = model_level_q - 1'b1;
    end
    if (packet_repair) begin
      if (32'(arrival_level) < QueueDepth) begin
        model_d[model_level_d[QueueLevelWidth-2:0]] = ingress_fuse_command.command;
        model_level_d = model_level_d + 1'b1;
        arrival_level = arrival_level + 1'b1;
      end else begin
        refused = refused + 1'b1;
      end
    end
    if (write_repair) begin
      if (32'(arrival_level) < QueueDepth) begin
        model_d[model_level_d[QueueLevelWidth-2:0]] = regs_fuse_command.code;
        model_level_d = model_level_d + 1'b1;
      end else begin
        refused = refused + 1'b1;
      end
    end
  end

  assign overflow_sum = {1'b0, model_overflow_q} + (CounterWidth + 1)'(refused);

  // the load after reset counts as the first running command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q          <= '0;
      model_level_q    <= '0;
      model_running_q  <= 1'b1;
      model_overflow_q <= '0;
    end else begin
      model_q       <= model_d;
      model_level_q <= model_level_d;
      if (queue_dist_start) begin
        model_running_q <= 1'b1;
      end else if (dist_queue_done) begin
        model_running_q <= 1'b0;
      end
      model_overflow_q <= overflow_sum[CounterWidth] ? CounterMax : overflow_sum[CounterWidth-1:0];
    end
  end

  // cycles since a node last held a grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= WaitWidth'(SettleCycles);
    end else if (sched_fuse_active) begin
      quiet_q <= '0;
    end else if (quiet_q != WaitWidth'(SettleCycles)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // consecutive cycles in which a queued command could start
  assign waiting = model_level_q != '0 && (!model_running_q || dist_queue_done) &&
      !sched_fuse_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!waiting) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // properties
  always_comb begin
    if (checking) begin
      f_level_range : assert (32'(queue_status_level) <= QueueDepth);
      f_level_tracks : assert (queue_status_level == model_level_q);
      f_hold_when_queued : assert (queue_status_level == '0 || fuse_sched_hold);
      f_start_in_order :
      assert (!queue_dist_start || (model_level_q != '0 && queue_dist_command == model_q[0]));
      f_one_running : assert (!queue_dist_start || !model_running_q || dist_queue_done);
      f_start_without_session :
      assert (!queue_dist_start || (!sched_fuse_active && fuse_sched_hold));
      f_start_after_settle : assert (!queue_dist_start || 32'(quiet_q) == SettleCycles);
      f_start_within_settle :
      assert (!(waiting && 32'(wait_q) >= SettleCycles) || queue_dist_start);
      f_overflow_counted : assert (queue_regs_overflow == model_overflow_q);
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_full_start :
      cover (queue_dist_start && 32'(model_level_q) == QueueDepth && packet_repair && write_repair);
      c_start_at_done : cover (queue_dist_start && model_running_q && dist_queue_done);
      c_overflow : cover (model_overflow_q == CounterWidth'(2));
    end
  end

endmodule

module enf_cmd_queue
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // arrivals
    input enf_ctrl_cmd_t    ingress_fuse_command,
    input enf_command_req_t regs_fuse_command,

    // start and finish
    input  logic                    sched_fuse_active,
    output logic                    queue_dist_start,
    output logic [CommandWidth-1:0] queue_dist_command,
    input  logic                    dist_queue_done,
    output logic                    fuse_sched_hold,

    // figures
    output logic [QueueLevelWidth-1:0] queue_status_level,
    output logic [   CounterWidth-1:0] queue_regs_undefined,
    output logic [   CounterWidth-1:0] queue_regs_overflow,
    output logic                       queue_regs_error
);

  localparam logic [QueueLevelWidth-1:0] FullLevel = QueueLevelWidth'(QueueDepth);
  localparam logic [CounterWidth-1:0] CounterMax = '1;
  localparam int unsigned SessionSettleWidth = 4;
  localparam logic [SessionSettleWidth-1:0] SessionSettle = SessionSettleWidth'(8);

  logic [        QueueDepth-1:0][CommandWidth-1:0] entry_q;
  logic [        QueueDepth-1:0][CommandWidth-1:0] entry_d;
  logic                                            entry_enable;
  logic [   QueueLevelWidth-1:0]                   level_q;
  logic [   QueueLevelWidth-1:0]                   level_d;
  logic                                            running_q;
  logic                                            running_d;

  logic                                            packet_repair;
  logic                                            packet_undefined;
  logic                                            write_repair;
  logic                                            write_undefined;
  logic                                            packet_push;
  logic                                            write_push;
  logic                                            packet_overflow;
  logic                                            write_overflow;
  logic                                            start;
  logic [SessionSettleWidth-1:0]                   quiet_q;
  logic                                            quiet_enable;
  logic [                   1:0]                   undefined_count;
  logic [                   1:0]                   overflow_count;
  logic [      CounterWidth-1:0]                   undefined_q;
  logic [      CounterWidth-1:0]                   overflow_q;
  logic [        CounterWidth:0]                   undefined_sum;
  logic [        CounterWidth:0]                   overflow_sum;
  logic                                            error_q;

  function automatic logic is_repair(input logic [CommandWidth-1:0] code);
    return code >= CTRL_REPAIR_ANALYZE && code <= CTRL_LOAD_BIRA;
  endfunction

  // arrival classes, the packet goes ahead of the write
  assign packet_repair = ingress_fuse_command.valid && !ingress_fuse_command.undefined && is_repair(
      ingress_fuse_command.command
  );
  assign packet_undefined = ingress_fuse_command.valid && ingress_fuse_command.undefined;
  assign write_repair = regs_fuse_command.valid && is_repair(regs_fuse_command.code);
  assign write_undefined = regs_fuse_command.valid && regs_fuse_command.code > CTRL_CLEAR_ERRORS;

  // the level seen is the one before this cycle's start
  assign packet_push = packet_repair && level_q != FullLevel;
  assign packet_overflow = packet_repair && level_q == FullLevel;
  assign write_push = write_repair && (level_q + QueueLevelWidth'(packet_push)) != FullLevel;
  assign write_overflow = write_repair && !write_push;

  // a node's session stays in progress, and its last BIRA result is still on its way to the
  // result store, for a few cycles after its grant drops. Commands wait until those have passed.
  assign quiet_enable = sched_fuse_active || quiet_q != SessionSettle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= SessionSettle;
    end else if (quiet_enable) begin
      quiet_q <= sched_fuse_active ? '0 : quiet_q + 1'b1;
    end
  end

  // the next command starts in the cycle of the done pulse, so busy drops for one cycle only
  assign start = (!running_q || dist_queue_done) && level_q != '0 && !sched_fuse_active &&
      quiet_q == SessionSettle;

  always_comb begin
    entry_d = entry_q;
    level_d = level_q;
    if (start) begin
      for (int unsigned index = 0; index < QueueDepth - 1; index++) begin
        entry_d[index] = entry_q[index+1];
      end
      entry_d[QueueDepth-1] = '0;
      level_d = level_q - 1'b1;
    end
    if (packet_push) begin
      entry_d[level_d[QueueLevelWidth-2:0]] = ingress_fuse_command.command;
      level_d = level_d + 1'b1;
    end
    if (write_push) begin
      entry_d[level_d[QueueLevelWidth-2:0]] = regs_fuse_command.code;
      level_d = level_d + 1'b1;
    end
  end

  assign entry_enable = start || packet_push || write_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      level_q <= '0;
    end else if (entry_enable) begin
      entry_q <= entry_d;
      level_q <= level_d;
    end
  end

  // the load after reset runs first
  always_comb begin
    running_d = running_q;
    if (dist_queue_done) begin
      running_d = 1'b0;
    end
    if (start) begin
      running_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b1;
    end else if (start || dist_queue_done) begin
      running_q <= running_d;
    end
  end

  // error counters
  assign undefined_count = 2'(packet_undefined) + 2'(write_undefined);
  assign overflow_count = 2'(packet_overflow) + 2'(write_overflow);
  assign undefined_sum = {1'b0, undefined_q} + (CounterWidth + 1)'(undefined_count);
  assign overflow_sum = {1'b0, overflow_q} + (CounterWidth + 1)'(overflow_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undefined_q <= '0;
    end else if (undefined_count != '0) begin
      undefined_q <= undefined_sum[CounterWidth] ? CounterMax : undefined_sum[CounterWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (overflow_count != '0) begin
      overflow_q <= overflow_sum[CounterWidth] ? CounterMax : overflow_sum[CounterWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else begin
      error_q <= undefined_count != '0 || overflow_count != '0;
    end
  end

  assign queue_dist_start = start;
  assign queue_dist_command = entry_q[0];
  assign fuse_sched_hold = running_q || level_q != '0;
  assign queue_status_level = level_q;
  assign queue_regs_undefined = undefined_q;
  assign queue_regs_overflow = overflow_q;
  assign queue_regs_error = error_q;

endmodule

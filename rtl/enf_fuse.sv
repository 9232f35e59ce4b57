module enf_fuse
  import enf_pkg::*;
  import enf_fuse_pkg::*;
#(
    parameter int unsigned NODE_COUNT  = 64,
    parameter bit          ENABLE_BIRA = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // commands
    input enf_ctrl_cmd_t                       ingress_fuse_command,
    input enf_command_req_t                    regs_fuse_command,
    input logic             [CounterWidth-1:0] regs_fuse_pulse,

    // control ring
    output enf_ctrl_req_t  fuse_ctrl_req,
    input  enf_ctrl_resp_t ctrl_fuse_resp,

    // scheduler
    output logic fuse_sched_hold,
    input  logic sched_fuse_active,

    // efuse macro
    output logic                     fuse_read_en,
    output logic                     fuse_program_en,
    output logic [FuseAddrWidth-1:0] fuse_addr,
    output logic [ FuseBitWidth-1:0] fuse_bit,
    input  logic                     fuse_read_valid,
    input  logic [    WordWidth-1:0] fuse_read_data,

    // registers
    output logic [   WordWidth-1:0]                fuse_regs_status,
    output logic [CounterWidth-1:0]                fuse_regs_load_cycles,
    output logic [             2:0][WordWidth-1:0] fuse_regs_analyze,
    output logic [CounterWidth-1:0]                fuse_regs_undefined,
    output logic [CounterWidth-1:0]                fuse_regs_overflow,
    output logic                                   fuse_regs_done,
    output logic                                   fuse_regs_error
);

  logic                                   queue_dist_start;
  logic             [   CommandWidth-1:0] queue_dist_command;
  logic                                   dist_queue_done;
  logic             [QueueLevelWidth-1:0] queue_status_level;
  logic                                   queue_regs_error;
  logic                                   dist_regs_error;

  logic                                   dist_fuse_read_valid;
  logic             [  FuseAddrWidth-1:0] dist_fuse_read_addr;
  logic                                   fuse_dist_read_ready;
  logic                                   fuse_dist_data_valid;
  logic             [      WordWidth-1:0] fuse_dist_data;
  logic                                   dist_fuse_program_valid;
  logic             [  FuseAddrWidth-1:0] dist_fuse_program_addr;
  logic             [   FuseBitWidth-1:0] dist_fuse_program_bit;
  logic                                   fuse_dist_program_ready;
  logic                                   fuse_dist_program_done;

  logic             [   FuseEndWidth-1:0] dist_status_end;
  logic                                   dist_status_load_done;
  logic                                   dist_status_load_error;
  logic                                   dist_status_header_error;
  logic                                   dist_status_busy;
  logic                                   dist_status_burn_done;
  logic                                   dist_status_burn_error;
  logic                                   dist_status_no_space;
  logic                                   dist_status_node_error;
  logic             [   CommandWidth-1:0] dist_status_command;
  enf_fuse_status_t                       status;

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
      .queue_regs_undefined(fuse_regs_undefined),
      .queue_regs_overflow (fuse_regs_overflow),
      .queue_regs_error    (queue_regs_error)
  );

  enf_repair_dist #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_dist (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .queue_dist_start        (queue_dist_start),
      .queue_dist_command      (queue_dist_command),
      .dist_queue_done         (dist_queue_done),
      .fuse_ctrl_req           (fuse_ctrl_req),
      .ctrl_fuse_resp          (ctrl_fuse_resp),
      .dist_fuse_read_valid    (dist_fuse_read_valid),
      .dist_fuse_read_addr     (dist_fuse_read_addr),
      .fuse_dist_read_ready    (fuse_dist_read_ready),
      .fuse_dist_data_valid    (fuse_dist_data_valid),
      .fuse_dist_data          (fuse_dist_data),
      .dist_fuse_program_valid (dist_fuse_program_valid),
      .dist_fuse_program_addr  (dist_fuse_program_addr),
      .dist_fuse_program_bit   (dist_fuse_program_bit),
      .fuse_dist_program_ready (fuse_dist_program_ready),
      .fuse_dist_program_done  (fuse_dist_program_done),
      .dist_status_end         (dist_status_end),
      .dist_status_load_done   (dist_status_load_done),
      .dist_status_load_error  (dist_status_load_error),
      .dist_status_header_error(dist_status_header_error),
      .dist_status_busy        (dist_status_busy),
      .dist_status_burn_done   (dist_status_burn_done),
      .dist_status_burn_error  (dist_status_burn_error),
      .dist_status_no_space    (dist_status_no_space),
      .dist_status_node_error  (dist_status_node_error),
      .dist_status_command     (dist_status_command),
      .dist_regs_load_cycles   (fuse_regs_load_cycles),
      .dist_regs_analyze       (fuse_regs_analyze),
      .dist_regs_done          (fuse_regs_done),
      .dist_regs_error         (dist_regs_error)
  );

  enf_fuse_ctrl u_fuse_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_fuse_pulse        (regs_fuse_pulse),
      .dist_fuse_read_valid   (dist_fuse_read_valid),
      .dist_fuse_read_addr    (dist_fuse_read_addr),
      .fuse_dist_read_ready   (fuse_dist_read_ready),
      .fuse_dist_data_valid   (fuse_dist_data_valid),
      .fuse_dist_data         (fuse_dist_data),
      .dist_fuse_program_valid(dist_fuse_program_valid),
      .dist_fuse_program_addr (dist_fuse_program_addr),
      .dist_fuse_program_bit  (dist_fuse_program_bit),
      .fuse_dist_program_ready(fuse_dist_program_ready),
      .fuse_dist_program_done (fuse_dist_program_done),
      .fuse_read_en           (fuse_read_en),
      .fuse_program_en        (fuse_program_en),
      .fuse_addr              (fuse_addr),
      .fuse_bit               (fuse_bit),
      .fuse_read_valid        (fuse_read_valid),
      .fuse_read_data         (fuse_read_data)
  );

  // fuse status word
  always_comb begin
    status              = '0;
    status.array_end    = dist_status_end;
    status.load_done    = dist_status_load_done;
    status.load_error   = dist_status_load_error;
    status.header_error = dist_status_header_error;
    status.busy         = dist_status_busy;
    status.burn_done    = dist_status_burn_done;
    status.burn_error   = dist_status_burn_error;
    status.no_space     = dist_status_no_space;
    status.bira_absent  = !ENABLE_BIRA;
    status.node_error   = dist_status_node_error;
    status.queue_level  = queue_status_level;
    status.command      = dist_status_command;
  end

  assign fuse_regs_status = status;

  assign fuse_regs_error  = dist_regs_error || queue_regs_error;

endmodule

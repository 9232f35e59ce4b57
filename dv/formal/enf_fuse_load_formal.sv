module enf_fuse_load_formal
  import enf_pkg::*;
  import enf_fuse_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input logic clk,
    input logic rst_n,

    input enf_ctrl_cmd_t                       ingress_fuse_command,
    input enf_command_req_t                    regs_fuse_command,
    input logic             [CounterWidth-1:0] regs_fuse_pulse,
    input enf_ctrl_resp_t                      ctrl_fuse_resp,
    input logic                                sched_fuse_active,
    input logic                                fuse_read_valid,
    input logic             [   WordWidth-1:0] fuse_read_data
);

  // outputs that these properties do not read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_ctrl_req_t                                      fuse_ctrl_req;
  logic                                               fuse_sched_hold;
  logic                                               fuse_read_en;
  logic                                               fuse_program_en;
  logic            [FuseAddrWidth-1:0]                fuse_addr;
  logic            [ FuseBitWidth-1:0]                fuse_bit;
  logic            [    WordWidth-1:0]                fuse_regs_status;
  logic            [ CounterWidth-1:0]                fuse_regs_load_cycles;
  logic            [              2:0][WordWidth-1:0] fuse_regs_analyze;
  logic            [ CounterWidth-1:0]                fuse_regs_undefined;
  logic            [ CounterWidth-1:0]                fuse_regs_overflow;
  logic                                               fuse_regs_done;
  logic                                               fuse_regs_error;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                               reset_seen;
  logic                                               checking;
  logic                                               read_valid;
  logic                                               read_ready;
  logic                                               data_valid;
  enf_walk_state_e                                    walk_state;
  enf_fuse_state_e                                    fuse_state;
  enf_dist_state_e                                    dist_state;
  enf_burn_state_e                                    burn_state;
  logic                                               burn_done;
  logic                                               walk_waits;

  enf_fuse #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_BIRA(1'b1)
  ) u_fuse (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ingress_fuse_command (ingress_fuse_command),
      .regs_fuse_command    (regs_fuse_command),
      .regs_fuse_pulse      (regs_fuse_pulse),
      .fuse_ctrl_req        (fuse_ctrl_req),
      .ctrl_fuse_resp       (ctrl_fuse_resp),
      .fuse_sched_hold      (fuse_sched_hold),
      .sched_fuse_active    (sched_fuse_active),
      .fuse_read_en         (fuse_read_en),
      .fuse_program_en      (fuse_program_en),
      .fuse_addr            (fuse_addr),
      .fuse_bit             (fuse_bit),
      .fuse_read_valid      (fuse_read_valid),
      .fuse_read_data       (fuse_read_data),
      .fuse_regs_status     (fuse_regs_status),
      .fuse_regs_load_cycles(fuse_regs_load_cycles),
      .fuse_regs_analyze    (fuse_regs_analyze),
      .fuse_regs_undefined  (fuse_regs_undefined),
      .fuse_regs_overflow   (fuse_regs_overflow),
      .fuse_regs_done       (fuse_regs_done),
      .fuse_regs_error      (fuse_regs_error)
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

  assign checking   = rst_n && reset_seen;

  // the read handshake between the fuse load and the fuse controller, inside the distributor
  assign read_valid = u_fuse.u_dist.u_load.load_fuse_read_valid;
  assign read_ready = u_fuse.u_dist.u_load.fuse_load_read_ready;
  assign data_valid = u_fuse.u_dist.u_load.fuse_load_data_valid;

  // states that the induction lemmas relate
  assign walk_state = u_fuse.u_dist.u_load.state_q;
  assign fuse_state = u_fuse.u_fuse_ctrl.state_q;
  assign dist_state = u_fuse.u_dist.state_q;
  assign burn_state = u_fuse.u_dist.g_bira.u_burn.state_q;
  assign burn_done  = u_fuse.u_dist.g_bira.u_burn.done_q;
  assign walk_waits = walk_state == WALK_HEADER_WAIT || walk_state == WALK_RECORD_WAIT;

  // properties
  always_comb begin
    if (checking) begin
      f_read_never_waits : assert (!read_valid || read_ready);
    end
  end

  // induction lemmas
  always_comb begin
    if (checking) begin
      f_walk_in_load :
      assert (walk_state == WALK_IDLE || dist_state == DIST_LOAD_WALK ||
          dist_state == DIST_BURN_MERGE);
      f_burn_in_program : assert (burn_state == BURN_IDLE || dist_state == DIST_BURN_PROGRAM);
      f_burn_done_in_program : assert (!burn_done || dist_state == DIST_BURN_PROGRAM);
      f_burn_done_idle : assert (!burn_done || burn_state == BURN_IDLE);
      f_read_in_flight :
      assert ((fuse_state == FUSE_READ_WAIT) == (walk_waits || burn_state == BURN_READ_WAIT));
      f_pulse_in_flight :
      assert ((fuse_state == FUSE_PULSE || fuse_state == FUSE_RECOVER) ==
          (burn_state == BURN_PULSE_WAIT));
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_read : cover (read_valid && read_ready);
      c_read_at_answer : cover (read_valid && read_ready && data_valid);
    end
  end

endmodule

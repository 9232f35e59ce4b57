module enf_ingress
  import enf_pkg::*;
  import enf_ingress_pkg::*;
#(
    parameter int unsigned NODE_COUNT  = 64,
    parameter bit          ENABLE_AXIS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic rst_released,

    // test port
    input logic                 tp_in_valid,
    input logic [WordWidth-1:0] tp_in_data,

    // tap bridge
    input  enf_port_word_t tap_ingress_word,
    output logic           ingress_tap_ready,
    input  logic           tap_ingress_abort,

    // axi4-stream port
    input  enf_port_word_t axis_ingress_word,
    output logic           ingress_axis_ready,
    input  logic           axis_ingress_credit,

    // registers
    input logic       [CounterWidth-1:0] regs_ingress_release_time,
    input logic       [CounterWidth-1:0] regs_ingress_stall_limit,
    input logic                          regs_ingress_lock_valid,
    input enf_owner_e                    regs_ingress_lock_owner,
    input logic                          regs_ingress_clear_errors,
    input logic       [   WordWidth-1:0] fuse_ingress_status,
    input logic       [   WordWidth-1:0] sched_ingress_status,

    output enf_ring_word_t      ingress_ring_word,
    output enf_owner_e          ingress_regs_owner,
    output enf_ingress_errors_t ingress_regs_errors,
    output logic                ingress_regs_error_event,
    output enf_ctrl_cmd_t       ingress_fuse_command
);

  enf_owner_e                        owner_current;
  enf_port_word_t                    owner_frame_word;
  enf_err_code_e                     owner_frame_error;
  logic                              owner_frame_idle;
  logic                              owner_frame_abort;
  logic                              owner_frame_credit;
  enf_ingress_drop_t                 owner_check_drop_q;

  logic                              frame_owner_busy;
  logic                              frame_owner_return;
  logic                              frame_owner_hold;
  logic                              frame_owner_spend;
  enf_ingress_port_t                 frame_check_word_q;

  logic                              check_ctrl_trailer_ok;
  enf_err_code_e                     check_errors_code;
  logic              [WordWidth-1:0] check_errors_word;

  logic                              ctrl_check_fill_valid;
  logic              [WordWidth-1:0] ctrl_check_fill_data;
  logic                              ctrl_errors_clear;

  // port arbitration
  enf_ingress_owner #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_AXIS(ENABLE_AXIS)
  ) u_owner (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_released             (rst_released),
      .tp_in_valid              (tp_in_valid),
      .tp_in_data               (tp_in_data),
      .tap_ingress_word         (tap_ingress_word),
      .ingress_tap_ready        (ingress_tap_ready),
      .tap_ingress_abort        (tap_ingress_abort),
      .axis_ingress_word        (axis_ingress_word),
      .ingress_axis_ready       (ingress_axis_ready),
      .axis_ingress_credit      (axis_ingress_credit),
      .regs_ingress_release_time(regs_ingress_release_time),
      .regs_ingress_lock_valid  (regs_ingress_lock_valid),
      .regs_ingress_lock_owner  (regs_ingress_lock_owner),
      .frame_owner_busy         (frame_owner_busy),
      .frame_owner_return       (frame_owner_return),
      .frame_owner_hold         (frame_owner_hold),
      .frame_owner_spend        (frame_owner_spend),
      .owner_current            (owner_current),
      .owner_frame_word         (owner_frame_word),
      .owner_frame_error        (owner_frame_error),
      .owner_frame_idle         (owner_frame_idle),
      .owner_frame_abort        (owner_frame_abort),
      .owner_frame_credit       (owner_frame_credit),
      .owner_check_drop_q       (owner_check_drop_q),
      .owner_q                  (ingress_regs_owner)
  );

  // framing and port register
  enf_ingress_frame u_frame (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_ingress_stall_limit(regs_ingress_stall_limit),
      .owner_current           (owner_current),
      .owner_frame_word        (owner_frame_word),
      .owner_frame_error       (owner_frame_error),
      .owner_frame_idle        (owner_frame_idle),
      .owner_frame_abort       (owner_frame_abort),
      .owner_frame_credit      (owner_frame_credit),
      .frame_owner_busy        (frame_owner_busy),
      .frame_owner_return      (frame_owner_return),
      .frame_owner_hold        (frame_owner_hold),
      .frame_owner_spend       (frame_owner_spend),
      .frame_check_word_q      (frame_check_word_q)
  );

  // crc check and check register
  enf_ingress_check u_check (
      .clk                  (clk),
      .rst_n                (rst_n),
      .frame_check_word_q   (frame_check_word_q),
      .ctrl_check_fill_valid(ctrl_check_fill_valid),
      .ctrl_check_fill_data (ctrl_check_fill_data),
      .check_ctrl_trailer_ok(check_ctrl_trailer_ok),
      .check_errors_code    (check_errors_code),
      .check_errors_word    (check_errors_word),
      .ingress_ring_word    (ingress_ring_word)
  );

  // controller frames and commands
  enf_ingress_ctrl #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_AXIS(ENABLE_AXIS)
  ) u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .frame_check_word_q     (frame_check_word_q),
      .check_ctrl_trailer_ok  (check_ctrl_trailer_ok),
      .errors_ctrl_state      (ingress_regs_errors),
      .owner_ctrl_owner       (ingress_regs_owner),
      .regs_ingress_lock_valid(regs_ingress_lock_valid),
      .regs_ingress_lock_owner(regs_ingress_lock_owner),
      .fuse_ingress_status    (fuse_ingress_status),
      .sched_ingress_status   (sched_ingress_status),
      .ctrl_check_fill_valid  (ctrl_check_fill_valid),
      .ctrl_check_fill_data   (ctrl_check_fill_data),
      .ctrl_errors_clear      (ctrl_errors_clear),
      .ingress_fuse_command   (ingress_fuse_command)
  );

  // error counters
  enf_ingress_errors u_errors (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .check_errors_code        (check_errors_code),
      .check_errors_word        (check_errors_word),
      .owner_check_drop_q       (owner_check_drop_q),
      .ctrl_errors_clear        (ctrl_errors_clear),
      .regs_ingress_clear_errors(regs_ingress_clear_errors),
      .ingress_regs_errors      (ingress_regs_errors),
      .ingress_regs_error_event (ingress_regs_error_event)
  );

endmodule

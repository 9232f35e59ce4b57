module enf_head
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64,
    parameter bit ENABLE_COMPARE = 1'b1,
    parameter bit ENABLE_BIRA = 1'b1,
    parameter bit ENABLE_AXIS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // tap
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // test port
    input  logic                 tp_in_valid,
    input  logic [WordWidth-1:0] tp_in_data,
    output logic                 tp_out_valid,
    output logic [WordWidth-1:0] tp_out_data,

    // axi4-stream in
    input  logic                 axis_in_tvalid,
    output logic                 axis_in_tready,
    input  logic [WordWidth-1:0] axis_in_tdata,
    input  logic                 axis_in_tlast,

    // axi4-stream out
    output logic                 axis_out_tvalid,
    input  logic                 axis_out_tready,
    output logic [WordWidth-1:0] axis_out_tdata,
    output logic                 axis_out_tlast,

    // apb4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [   WordWidth-1:0] apb_pwdata,
    input  logic [             3:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [   WordWidth-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq,

    // efuse macro
    output logic                     fuse_read_en,
    output logic                     fuse_program_en,
    output logic [FuseAddrWidth-1:0] fuse_addr,
    output logic [ FuseBitWidth-1:0] fuse_bit,
    input  logic                     fuse_read_valid,
    input  logic [    WordWidth-1:0] fuse_read_data,

    // ring
    output logic                                 core_rst_n,
    output logic           [NODE_COUNT-1:0]      regs_node_enable,
    output enf_ring_word_t                       ingress_ring_word,
    input  enf_ring_word_t                       ring_egress_word,
    output enf_ctrl_word_t                       master_ring_word,
    input  enf_ctrl_word_t                       ring_master_word,
    input  logic           [NODE_COUNT-1:0][2:0] node_sched_request,
    output logic           [NODE_COUNT-1:0][2:0] sched_node_grant,
    input  logic           [NODE_COUNT-1:0]      node_regs_irq
);

  logic                                                  core_released;
  logic                                                  ingress_rst_n;
  logic                                                  ingress_released;

  enf_port_word_t                                        tap_ingress_word;
  logic                                                  ingress_tap_ready;
  logic                                                  tap_ingress_abort;
  enf_port_word_t                                        axis_ingress_word;
  logic                                                  ingress_axis_ready;
  logic                                                  axis_ingress_credit;
  enf_port_word_t                                        egress_axis_word;
  logic                                                  axis_egress_ready;

  logic                [CounterWidth-1:0]                regs_ingress_release_time;
  logic                [CounterWidth-1:0]                regs_ingress_stall_limit;
  logic                                                  regs_ingress_lock_valid;
  enf_owner_e                                            regs_ingress_lock_owner;
  logic                                                  regs_ingress_clear_errors;

  enf_owner_e                                            ingress_regs_owner;
  enf_ingress_errors_t                                   ingress_regs_errors;
  logic                                                  ingress_regs_error_event;
  enf_ctrl_cmd_t                                         ingress_fuse_command;

  enf_ctrl_req_t                                         regs_ctrl_req;
  logic                                                  ctrl_regs_accept;
  enf_ctrl_resp_t                                        ctrl_regs_resp;
  enf_ctrl_req_t                                         fuse_ctrl_req;
  enf_ctrl_resp_t                                        ctrl_fuse_resp;

  logic                [BistCapWidth-1:0]                regs_sched_cap;
  logic                [   WordWidth-1:0]                sched_regs_status;
  logic                                                  sched_regs_idle;
  logic                                                  sched_fuse_active;
  logic                                                  fuse_sched_hold;

  logic                [CounterWidth-1:0]                regs_fuse_pulse;
  enf_command_req_t                                      regs_fuse_command;
  logic                [   WordWidth-1:0]                fuse_regs_status;
  logic                [CounterWidth-1:0]                fuse_regs_load_cycles;
  logic                [             2:0][WordWidth-1:0] fuse_regs_analyze;
  logic                [CounterWidth-1:0]                fuse_regs_undefined;
  logic                [CounterWidth-1:0]                fuse_regs_overflow;
  logic                                                  fuse_regs_done;
  logic                                                  fuse_regs_error;



  // core reset
  enf_reset_sync u_core_reset_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n  (core_rst_n),
      .rst_released(core_released)
  );

  // the ingress leaves reset four edges after the ring, when every powered partition is out of
  // reset, so the first word sampled on a port reaches every node while it is available
  enf_reset_sync #(
      .STAGES(IngressResetStages)
  ) u_ingress_reset_sync (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .rst_sync_n  (ingress_rst_n),
      .rst_released(ingress_released)
  );

  // ingress
  enf_ingress #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_AXIS(ENABLE_AXIS)
  ) u_ingress (
      .clk                      (clk),
      .rst_n                    (ingress_rst_n),
      .rst_released             (ingress_released),
      .tp_in_valid              (tp_in_valid),
      .tp_in_data               (tp_in_data),
      .tap_ingress_word         (tap_ingress_word),
      .ingress_tap_ready        (ingress_tap_ready),
      .tap_ingress_abort        (tap_ingress_abort),
      .axis_ingress_word        (axis_ingress_word),
      .ingress_axis_ready       (ingress_axis_ready),
      .axis_ingress_credit      (axis_ingress_credit),
      .regs_ingress_release_time(regs_ingress_release_time),
      .regs_ingress_stall_limit (regs_ingress_stall_limit),
      .regs_ingress_lock_valid  (regs_ingress_lock_valid),
      .regs_ingress_lock_owner  (regs_ingress_lock_owner),
      .regs_ingress_clear_errors(regs_ingress_clear_errors),
      .fuse_ingress_status      (fuse_regs_status),
      .sched_ingress_status     (sched_regs_status),
      .ingress_ring_word        (ingress_ring_word),
      .ingress_regs_owner       (ingress_regs_owner),
      .ingress_regs_errors      (ingress_regs_errors),
      .ingress_regs_error_event (ingress_regs_error_event),
      .ingress_fuse_command     (ingress_fuse_command)
  );

  // egress
  enf_egress u_egress (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .ring_egress_word (ring_egress_word),
      .tp_out_valid     (tp_out_valid),
      .tp_out_data      (tp_out_data),
      .egress_axis_word (egress_axis_word),
      .axis_egress_ready(axis_egress_ready)
  );

  // tap bridge
  enf_tap_bridge u_tap_bridge (
      .tck              (tck),
      .trst_n           (trst_n),
      .tms              (tms),
      .tdi              (tdi),
      .tdo              (tdo),
      .tdo_en           (tdo_en),
      .clk              (clk),
      .rst_n            (core_rst_n),
      .tap_ingress_word (tap_ingress_word),
      .ingress_tap_ready(ingress_tap_ready),
      .tap_ingress_abort(tap_ingress_abort),
      .ingress_tap_owner(ingress_regs_owner == OWNER_TAP)
  );

  // axi4-stream ports, ready only once the ingress is out of reset
  enf_axis_in #(
      .ENABLE_AXIS(ENABLE_AXIS)
  ) u_axis_in (
      .clk               (clk),
      .rst_n             (ingress_rst_n),
      .rst_released      (ingress_released),
      .axis_in_tvalid    (axis_in_tvalid),
      .axis_in_tready    (axis_in_tready),
      .axis_in_tdata     (axis_in_tdata),
      .axis_in_tlast     (axis_in_tlast),
      .axis_ingress_word (axis_ingress_word),
      .ingress_axis_ready(ingress_axis_ready)
  );

  enf_axis_out #(
      .ENABLE_AXIS(ENABLE_AXIS)
  ) u_axis_out (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .egress_axis_word   (egress_axis_word),
      .axis_egress_ready  (axis_egress_ready),
      .axis_out_tvalid    (axis_out_tvalid),
      .axis_out_tready    (axis_out_tready),
      .axis_out_tdata     (axis_out_tdata),
      .axis_out_tlast     (axis_out_tlast),
      .axis_ingress_credit(axis_ingress_credit)
  );

  // register block
  enf_regs #(
      .NODE_COUNT    (NODE_COUNT),
      .ENABLE_COMPARE(ENABLE_COMPARE),
      .ENABLE_BIRA   (ENABLE_BIRA),
      .ENABLE_AXIS   (ENABLE_AXIS)
  ) u_regs (
      .clk                      (clk),
      .rst_n                    (core_rst_n),
      .rst_released             (core_released),
      .ingress_released         (ingress_released),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .irq                      (irq),
      .regs_ingress_release_time(regs_ingress_release_time),
      .regs_ingress_stall_limit (regs_ingress_stall_limit),
      .regs_ingress_lock_valid  (regs_ingress_lock_valid),
      .regs_ingress_lock_owner  (regs_ingress_lock_owner),
      .regs_ingress_clear_errors(regs_ingress_clear_errors),
      .ingress_regs_owner       (ingress_regs_owner),
      .ingress_regs_errors      (ingress_regs_errors),
      .ingress_regs_error_event (ingress_regs_error_event),
      .regs_node_enable         (regs_node_enable),
      .node_regs_irq            (node_regs_irq),
      .regs_ctrl_req            (regs_ctrl_req),
      .ctrl_regs_accept         (ctrl_regs_accept),
      .ctrl_regs_resp           (ctrl_regs_resp),
      .regs_sched_cap           (regs_sched_cap),
      .sched_regs_status        (sched_regs_status),
      .sched_regs_idle          (sched_regs_idle),
      .regs_fuse_pulse          (regs_fuse_pulse),
      .regs_fuse_command        (regs_fuse_command),
      .fuse_regs_status         (fuse_regs_status),
      .fuse_regs_load_cycles    (fuse_regs_load_cycles),
      .fuse_regs_analyze        (fuse_regs_analyze),
      .fuse_regs_undefined      (fuse_regs_undefined),
      .fuse_regs_overflow       (fuse_regs_overflow),
      .fuse_regs_done           (fuse_regs_done),
      .fuse_regs_error          (fuse_regs_error)
  );

  // control ring master
  enf_ctrl_master u_ctrl_master (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .fuse_ctrl_req   (fuse_ctrl_req),
      .ctrl_fuse_resp  (ctrl_fuse_resp),
      .regs_ctrl_req   (regs_ctrl_req),
      .ctrl_regs_accept(ctrl_regs_accept),
      .ctrl_regs_resp  (ctrl_regs_resp),
      .master_ring_word(master_ring_word),
      .ring_master_word(ring_master_word)
  );

  // test scheduler
  enf_sched #(
      .NODE_COUNT(NODE_COUNT)
  ) u_sched (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .node_sched_request(node_sched_request),
      .sched_node_grant  (sched_node_grant),
      .regs_sched_cap    (regs_sched_cap),
      .fuse_sched_hold   (fuse_sched_hold),
      .sched_fuse_active (sched_fuse_active),
      .sched_regs_status (sched_regs_status),
      .sched_regs_idle   (sched_regs_idle)
  );

  // fuse controller, repair distributor and command queue
  enf_fuse #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_fuse (
      .clk                  (clk),
      .rst_n                (core_rst_n),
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

endmodule

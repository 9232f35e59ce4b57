module enf_regs
  import enf_pkg::*;
  import enf_regs_pkg::*;
#(
    parameter int unsigned NODE_COUNT     = 64,
    parameter bit          ENABLE_COMPARE = 1'b1,
    parameter bit          ENABLE_BIRA    = 1'b1,
    parameter bit          ENABLE_AXIS    = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic rst_released,
    input logic ingress_released,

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

    // ingress
    output logic                [CounterWidth-1:0] regs_ingress_release_time,
    output logic                [CounterWidth-1:0] regs_ingress_stall_limit,
    output logic                                   regs_ingress_lock_valid,
    output enf_owner_e                             regs_ingress_lock_owner,
    output logic                                   regs_ingress_clear_errors,
    input  enf_owner_e                             ingress_regs_owner,
    input  enf_ingress_errors_t                    ingress_regs_errors,
    input  logic                                   ingress_regs_error_event,

    // nodes
    output logic [NODE_COUNT-1:0] regs_node_enable,
    input  logic [NODE_COUNT-1:0] node_regs_irq,

    // control ring master
    output enf_ctrl_req_t  regs_ctrl_req,
    input  logic           ctrl_regs_accept,
    input  enf_ctrl_resp_t ctrl_regs_resp,

    // scheduler
    output logic [BistCapWidth-1:0] regs_sched_cap,
    input  logic [   WordWidth-1:0] sched_regs_status,
    input  logic                    sched_regs_idle,

    // fuse and repair distributor
    output logic             [CounterWidth-1:0]                regs_fuse_pulse,
    output enf_command_req_t                                   regs_fuse_command,
    input  logic             [   WordWidth-1:0]                fuse_regs_status,
    input  logic             [CounterWidth-1:0]                fuse_regs_load_cycles,
    input  logic             [             2:0][WordWidth-1:0] fuse_regs_analyze,
    input  logic             [CounterWidth-1:0]                fuse_regs_undefined,
    input  logic             [CounterWidth-1:0]                fuse_regs_overflow,
    input  logic                                               fuse_regs_done,
    input  logic                                               fuse_regs_error
);

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_REQUEST,
    WINDOW_RESPONSE
  } enf_window_state_e;

  enf_apb_addr_t                     address;
  logic                              access;
  logic                              block_access;
  logic                              window_access;
  logic                              window_absent;
  logic                              block_write;
  logic              [WordWidth-1:0] block_rdata;
  logic                              block_hit;
  logic              [PageWidth-1:0] node_page;
  enf_window_state_e                 window_state_q;
  enf_window_state_e                 window_state_d;
  enf_ctrl_req_t                     request_q;
  enf_ctrl_req_t                     request_d;
  logic                              request_enable;
  logic                              ready;
  logic                              error;
  logic              [WordWidth-1:0] read_data;
  logic                              window_open;

  // strobes, protection and the byte offset are ignored, and every write is a full word
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              ignored;
  assign ignored = ^{apb_pstrb, apb_pprot, address.byte_offset};
  /* verilator lint_on UNUSEDSIGNAL */

  // decode
  assign address = enf_apb_addr_t'(apb_paddr);
  assign access = apb_psel && apb_penable;
  assign block_access = access && !address.window;
  assign window_access = access && address.window;
  assign window_absent = 32'(address.node) >= NODE_COUNT;

  // block registers complete at once
  assign block_write = block_access && apb_pwrite && block_hit;

  enf_regs_block #(
      .NODE_COUNT    (NODE_COUNT),
      .ENABLE_COMPARE(ENABLE_COMPARE),
      .ENABLE_BIRA   (ENABLE_BIRA),
      .ENABLE_AXIS   (ENABLE_AXIS)
  ) u_block (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_block_write          (block_write),
      .apb_block_offset         (apb_paddr[ApbAddrWidth-2:2]),
      .apb_block_wdata          (apb_pwdata),
      .block_apb_rdata          (block_rdata),
      .block_apb_hit            (block_hit),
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
      .regs_node_page           (node_page),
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
      .fuse_regs_error          (fuse_regs_error),
      .irq                      (irq)
  );

  // the window opens with the ingress, once powered partitions have left reset, so an early
  // access waits instead of finding its partition registers in reset
  assign window_open = ingress_released;

  // node window through the control ring, one access outstanding
  always_comb begin
    window_state_d = window_state_q;
    request_d      = request_q;
    request_enable = 1'b0;
    unique case (window_state_q)
      WINDOW_IDLE: begin
        if (window_access && !window_absent && window_open) begin
          window_state_d = WINDOW_REQUEST;
          request_enable = 1'b1;
          request_d.valid = 1'b1;
          request_d.op = apb_pwrite ? CTRL_RING_WRITE : CTRL_RING_READ;
          request_d.node = address.node;
          request_d.addr = address.word;
          request_d.data = apb_pwrite ? apb_pwdata : WordWidth'(node_page);
        end
      end
      WINDOW_REQUEST: begin
        if (ctrl_regs_accept) begin
          window_state_d = WINDOW_RESPONSE;
          request_enable = 1'b1;
          request_d      = '0;
        end
      end
      WINDOW_RESPONSE: begin
        if (ctrl_regs_resp.valid) begin
          window_state_d = WINDOW_IDLE;
        end
      end
      default: window_state_d = WINDOW_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_state_q <= WINDOW_IDLE;
    end else begin
      window_state_q <= window_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else if (request_enable) begin
      request_q <= request_d;
    end
  end

  assign regs_ctrl_req = request_q;

  // completion
  always_comb begin
    ready     = 1'b0;
    error     = 1'b0;
    read_data = '0;
    if (block_access) begin
      ready     = 1'b1;
      error     = !block_hit;
      read_data = block_hit && !apb_pwrite ? block_rdata : '0;
    end else if (window_access && window_absent) begin
      ready = 1'b1;
      error = 1'b1;
    end else if (window_access && window_state_q == WINDOW_RESPONSE && ctrl_regs_resp.valid) begin
      ready     = 1'b1;
      error     = ctrl_regs_resp.error;
      read_data = apb_pwrite ? '0 : ctrl_regs_resp.data;
    end
  end

  // nothing completes while the core is in reset
  assign apb_pready  = rst_released && ready;
  assign apb_pslverr = rst_released && ready && error;
  assign apb_prdata  = rst_released && ready ? read_data : '0;

endmodule

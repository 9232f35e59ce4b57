module enf_regs_block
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

    // access from the apb completer
    input  logic                        apb_block_write,
    input  logic [BlockOffsetWidth-1:0] apb_block_offset,
    input  logic [       WordWidth-1:0] apb_block_wdata,
    output logic [       WordWidth-1:0] block_apb_rdata,
    output logic                        block_apb_hit,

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
    output logic [ PageWidth-1:0] regs_node_page,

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
    input  logic                                               fuse_regs_error,

    output logic irq
);

  typedef struct packed {
    logic [WordWidth-4:0] reserved;
    enf_owner_e           lock_owner;
    logic                 lock_valid;
  } enf_control_reg_t;

  logic             [CounterWidth-1:0] release_time_q;
  logic             [CounterWidth-1:0] stall_limit_q;
  enf_control_reg_t                    control_q;
  logic             [  NODE_COUNT-1:0] node_enable_q;
  logic             [MaxNodeCount-1:0] node_enable_wide;
  logic             [  NODE_COUNT-1:0] node_irq_q;
  logic             [MaxNodeCount-1:0] node_irq_wide;
  logic             [BistCapWidth-1:0] bist_cap_q;
  logic             [CounterWidth-1:0] fuse_pulse_q;
  logic             [   PageWidth-1:0] node_page_q;
  enf_command_req_t                    command_q;
  logic                                clear_errors_q;
  logic                                clear_errors_d;
  logic             [   WordWidth-1:0] irq_block_status;
  logic             [   WordWidth-1:0] irq_block_enable;
  logic             [   WordWidth-1:0] read_data;
  logic                                read_hit;
  logic             [   WordWidth-1:0] id_word;

  // write strobes
  logic                                write_control;
  logic                                write_release_time;
  logic                                write_stall_limit;
  logic                                write_error_clear;
  logic                                write_node_enable0;
  logic                                write_node_enable1;
  logic                                write_irq_status;
  logic                                write_irq_enable;
  logic                                write_bist_cap;
  logic                                write_command;
  logic                                write_fuse_pulse;
  logic                                write_node_page;

  function automatic logic is_write(input logic [BlockOffsetWidth-1:0] offset,
                                    input logic [ApbAddrWidth-1:0] register);
    return offset == BlockOffsetWidth'(register >> 2);
  endfunction

  assign write_control      = apb_block_write && is_write(apb_block_offset, RegControl);
  assign write_release_time = apb_block_write && is_write(apb_block_offset, RegReleaseTime);
  assign write_stall_limit  = apb_block_write && is_write(apb_block_offset, RegStallLimit);
  assign write_error_clear  = apb_block_write && is_write(apb_block_offset, RegErrorClear);
  assign write_node_enable0 = apb_block_write && is_write(apb_block_offset, RegNodeEnable0);
  assign write_node_enable1 = apb_block_write && is_write(apb_block_offset, RegNodeEnable1);
  assign write_irq_status   = apb_block_write && is_write(apb_block_offset, RegIrqStatus);
  assign write_irq_enable   = apb_block_write && is_write(apb_block_offset, RegIrqEnable);
  assign write_bist_cap     = apb_block_write && is_write(apb_block_offset, RegBistCap);
  assign write_command      = apb_block_write && is_write(apb_block_offset, RegCommand);
  assign write_fuse_pulse   = apb_block_write && is_write(apb_block_offset, RegFusePulse);
  assign write_node_page    = apb_block_write && is_write(apb_block_offset, RegNodePage);

  // ingress settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_q <= '0;
    end else if (write_control) begin
      control_q <= enf_control_reg_t'(WordWidth'(apb_block_wdata[2:0]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_time_q <= ReleaseTimeReset;
    end else if (write_release_time) begin
      release_time_q <= apb_block_wdata[CounterWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_limit_q <= StallLimitReset;
    end else if (write_stall_limit) begin
      stall_limit_q <= apb_block_wdata[CounterWidth-1:0];
    end
  end

  // error clear, from its own register or command 5
  assign clear_errors_d = (write_error_clear && apb_block_wdata[0]) ||
      (write_command && apb_block_wdata[3:0] == CTRL_CLEAR_ERRORS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_errors_q <= 1'b0;
    end else begin
      clear_errors_q <= clear_errors_d;
    end
  end

  assign regs_ingress_release_time = release_time_q;
  assign regs_ingress_stall_limit = stall_limit_q;
  assign regs_ingress_lock_valid = control_q.lock_valid;
  assign regs_ingress_lock_owner = control_q.lock_owner;
  assign regs_ingress_clear_errors = clear_errors_q;

  // node enables, absent nodes read zero
  assign node_enable_wide = MaxNodeCount'(node_enable_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_enable_q <= '1;
    end else begin
      for (int unsigned node = 0; node < NODE_COUNT; node++) begin
        if (node < WordWidth ? write_node_enable0 : write_node_enable1) begin
          node_enable_q[node] <= apb_block_wdata[node%WordWidth];
        end
      end
    end
  end

  assign regs_node_enable = node_enable_q;

  // node interrupt lines, registered once at the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_irq_q <= '0;
    end else begin
      node_irq_q <= node_regs_irq;
    end
  end

  assign node_irq_wide = MaxNodeCount'(node_irq_q);

  // scheduler cap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_cap_q <= BistCapReset;
    end else if (write_bist_cap) begin
      bist_cap_q <= apb_block_wdata[BistCapWidth-1:0];
    end
  end

  assign regs_sched_cap = bist_cap_q;

  // fuse settings and commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_pulse_q <= FusePulseReset;
    end else if (write_fuse_pulse) begin
      fuse_pulse_q <= apb_block_wdata[CounterWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q <= '0;
    end else begin
      command_q.valid <= write_command;
      command_q.code  <= write_command ? apb_block_wdata[3:0] : '0;
    end
  end

  assign regs_fuse_pulse   = fuse_pulse_q;
  assign regs_fuse_command = command_q;

  // page for node page reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_page_q <= '0;
    end else if (write_node_page) begin
      node_page_q <= apb_block_wdata[PageWidth-1:0];
    end
  end

  assign regs_node_page = node_page_q;

  // interrupts
  enf_regs_irq u_irq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .block_irq_status_write  (write_irq_status),
      .block_irq_enable_write  (write_irq_enable),
      .block_irq_wdata         (apb_block_wdata[IrqWidth-1:0]),
      .ingress_regs_error_event(ingress_regs_error_event),
      .node_irq_line           (node_irq_q != '0),
      .fuse_regs_done          (fuse_regs_done),
      .fuse_regs_error         (fuse_regs_error),
      .sched_regs_idle         (sched_regs_idle),
      .irq_block_status        (irq_block_status),
      .irq_block_enable        (irq_block_enable),
      .irq                     (irq)
  );

  // read
  assign id_word = {IdMarker, 5'd0, ENABLE_AXIS, ENABLE_BIRA, ENABLE_COMPARE, 8'(NODE_COUNT)};

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    unique case (apb_block_offset)
      BlockOffsetWidth'(RegId >> 2): read_data = id_word;
      BlockOffsetWidth'(RegControl >> 2): read_data = WordWidth'(control_q);
      BlockOffsetWidth'(RegReleaseTime >> 2): read_data = WordWidth'(release_time_q);
      BlockOffsetWidth'(RegStallLimit >> 2): read_data = WordWidth'(stall_limit_q);
      BlockOffsetWidth'(RegOwner >> 2): read_data = WordWidth'(ingress_regs_owner);
      BlockOffsetWidth'(RegErrors0 >> 2):
      read_data = {ingress_regs_errors.crc_errors, ingress_regs_errors.header_errors};
      BlockOffsetWidth'(RegErrors1 >> 2):
      read_data = {ingress_regs_errors.ownership_errors, ingress_regs_errors.truncations};
      BlockOffsetWidth'(RegErrors2 >> 2):
      read_data = WordWidth'(ingress_regs_errors.framing_errors);
      BlockOffsetWidth'(RegLastError >> 2): read_data = WordWidth'(ingress_regs_errors.last_code);
      BlockOffsetWidth'(RegLastErrorHeader >> 2): read_data = ingress_regs_errors.last_header;
      BlockOffsetWidth'(RegErrorClear >> 2): read_data = '0;
      BlockOffsetWidth'(RegNodeEnable0 >> 2): read_data = node_enable_wide[WordWidth-1:0];
      BlockOffsetWidth'(RegNodeEnable1 >> 2):
      read_data = node_enable_wide[MaxNodeCount-1:WordWidth];
      BlockOffsetWidth'(RegNodeIrq0 >> 2): read_data = node_irq_wide[WordWidth-1:0];
      BlockOffsetWidth'(RegNodeIrq1 >> 2): read_data = node_irq_wide[MaxNodeCount-1:WordWidth];
      BlockOffsetWidth'(RegIrqStatus >> 2): read_data = irq_block_status;
      BlockOffsetWidth'(RegIrqEnable >> 2): read_data = irq_block_enable;
      BlockOffsetWidth'(RegBistCap >> 2): read_data = WordWidth'(bist_cap_q);
      BlockOffsetWidth'(RegBistStatus >> 2): read_data = sched_regs_status;
      BlockOffsetWidth'(RegCommand >> 2): read_data = '0;
      BlockOffsetWidth'(RegCommandErrors >> 2):
      read_data = {fuse_regs_undefined, fuse_regs_overflow};
      BlockOffsetWidth'(RegFuseStatus >> 2): read_data = fuse_regs_status;
      BlockOffsetWidth'(RegFusePulse >> 2): read_data = WordWidth'(fuse_pulse_q);
      BlockOffsetWidth'(RegFuseLoadCycles >> 2): read_data = WordWidth'(fuse_regs_load_cycles);
      BlockOffsetWidth'(RegAnalyze0 >> 2): read_data = fuse_regs_analyze[0];
      BlockOffsetWidth'(RegAnalyze1 >> 2): read_data = fuse_regs_analyze[1];
      BlockOffsetWidth'(RegAnalyze2 >> 2): read_data = fuse_regs_analyze[2];
      BlockOffsetWidth'(RegNodePage >> 2): read_data = WordWidth'(node_page_q);
      default: read_hit = 1'b0;
    endcase
  end

  assign block_apb_rdata = read_data;
  assign block_apb_hit   = read_hit;

endmodule

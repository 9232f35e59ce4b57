module enf_regs_irq_checker
  import enf_pkg::*;
  import enf_regs_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 block_irq_status_write,
    input logic                 block_irq_enable_write,
    input logic [ IrqWidth-1:0] block_irq_wdata,
    input logic                 ingress_regs_error_event,
    input logic                 node_irq_line,
    input logic                 fuse_regs_done,
    input logic                 fuse_regs_error,
    input logic                 sched_regs_idle,
    input logic [WordWidth-1:0] irq_block_status,
    input logic [WordWidth-1:0] irq_block_enable,
    input logic                 irq
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  // status bits, the node bit at 1 follows the lines
  localparam int unsigned NodeBit = 1;

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  logic                running_q;
  logic [IrqWidth-1:0] events;
  logic [IrqWidth-1:0] status;
  logic [IrqWidth-1:0] enable;
  logic [IrqWidth-1:0] previous_status_q;
  logic [IrqWidth-1:0] previous_enable_q;
  // the node bit has no event and no clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IrqWidth-1:0] previous_events_q;
  logic [IrqWidth-1:0] previous_cleared_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                previous_enable_write_q;
  logic [IrqWidth-1:0] previous_wdata_q;

  assign events = {
    sched_regs_idle, fuse_regs_error, fuse_regs_done, 1'b0, ingress_regs_error_event
  };
  assign status = irq_block_status[IrqWidth-1:0];
  assign enable = irq_block_enable[IrqWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q               <= 1'b0;
      previous_events_q       <= '0;
      previous_status_q       <= '0;
      previous_enable_q       <= '0;
      previous_cleared_q      <= '0;
      previous_enable_write_q <= 1'b0;
      previous_wdata_q        <= '0;
    end else begin
      running_q               <= 1'b1;
      previous_events_q       <= events;
      previous_status_q       <= status;
      previous_enable_q       <= enable;
      previous_cleared_q      <= block_irq_status_write ? block_irq_wdata : '0;
      previous_enable_write_q <= block_irq_enable_write;
      previous_wdata_q        <= block_irq_wdata;
    end
  end

  // sticky event bits
  for (genvar index = 0; index < IrqWidth; index++) begin : g_sticky
    if (index != NodeBit) begin : g_event_bit
      a_set_by_event :
      assert property (running_q && previous_events_q[index] |-> status[index]);

      a_held_until_cleared :
      assert property (running_q && previous_status_q[index] && !previous_cleared_q[index] |->
          status[index]);

      a_cleared_by_one :
      assert property (running_q && previous_cleared_q[index] && !previous_events_q[index] |->
          !status[index]);

      a_rise_by_event :
      assert property (running_q && !previous_status_q[index] && status[index] |->
          previous_events_q[index]);
    end
  end

  a_node_bit :
  assert property (status[NodeBit] == node_irq_line);

  a_status_upper_zero :
  assert property (irq_block_status[WordWidth-1:IrqWidth] == '0);

  // enables
  a_enable_written :
  assert property (running_q && previous_enable_write_q |-> enable == previous_wdata_q);

  a_enable_kept :
  assert property (running_q && !previous_enable_write_q |-> enable == previous_enable_q);

  a_enable_upper_zero :
  assert property (irq_block_enable[WordWidth-1:IrqWidth] == '0);

  // line one cycle behind the enabled status
  a_irq :
  assert property (running_q |-> irq == ((previous_status_q & previous_enable_q) != '0));

  c_irq :
  cover property (irq);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_regs_irq enf_regs_irq_checker u_enf_regs_irq_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .block_irq_status_write  (block_irq_status_write),
    .block_irq_enable_write  (block_irq_enable_write),
    .block_irq_wdata         (block_irq_wdata),
    .ingress_regs_error_event(ingress_regs_error_event),
    .node_irq_line           (node_irq_line),
    .fuse_regs_done          (fuse_regs_done),
    .fuse_regs_error         (fuse_regs_error),
    .sched_regs_idle         (sched_regs_idle),
    .irq_block_status        (irq_block_status),
    .irq_block_enable        (irq_block_enable),
    .irq                     (irq)
);

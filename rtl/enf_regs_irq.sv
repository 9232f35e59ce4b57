module enf_regs_irq
  import enf_pkg::*;
  import enf_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                block_irq_status_write,
    input logic                block_irq_enable_write,
    input logic [IrqWidth-1:0] block_irq_wdata,

    input logic ingress_regs_error_event,
    input logic node_irq_line,
    input logic fuse_regs_done,
    input logic fuse_regs_error,
    input logic sched_regs_idle,

    output logic [WordWidth-1:0] irq_block_status,
    output logic [WordWidth-1:0] irq_block_enable,
    output logic                 irq
);

  enf_block_irq_t status_q;
  enf_block_irq_t status_d;
  enf_block_irq_t status;
  enf_block_irq_t events;
  enf_block_irq_t cleared;
  enf_block_irq_t enable_q;
  logic           irq_q;

  // events
  always_comb begin
    events               = '0;
    events.ingress_error = ingress_regs_error_event;
    events.command_done  = fuse_regs_done;
    events.command_error = fuse_regs_error;
    events.bist_idle     = sched_regs_idle;
  end

  // write 1 to clear, an event in the same cycle wins
  assign cleared  = block_irq_status_write ? enf_block_irq_t'(block_irq_wdata) : '0;
  assign status_d = events | (status_q & ~cleared);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (events != '0 || block_irq_status_write) begin
      status_q <= status_d;
    end
  end

  // the node bit follows the lines
  always_comb begin
    status      = status_q;
    status.node = node_irq_line;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (block_irq_enable_write) begin
      enable_q <= enf_block_irq_t'(block_irq_wdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (status & enable_q) != '0;
    end
  end

  assign irq_block_status = WordWidth'(status);
  assign irq_block_enable = WordWidth'(enable_q);
  assign irq = irq_q;

endmodule

module enf_node_irq
  import enf_pkg::*;
  import enf_node_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // status flags, with the command error as a pulse
    input enf_node_irq_t flags_irq_level,

    // register writes
    input logic                  [NodeIrqBits-1:0] regs_irq_clear,
    input enf_irq_enable_write_t                   regs_irq_enable,

    output logic [NodeIrqBits-1:0] irq_regs_status,
    output logic [NodeIrqBits-1:0] irq_regs_enable,
    output logic                   node_regs_irq
);

  enf_node_irq_t                   level_q;
  enf_node_irq_t                   event_mask;
  logic          [NodeIrqBits-1:0] set;
  logic          [NodeIrqBits-1:0] status_q;
  logic          [NodeIrqBits-1:0] status_d;
  logic          [NodeIrqBits-1:0] enable_q;
  logic          [NodeIrqBits-1:0] enable_d;
  logic                            line_q;

  // rising flags, the command error is an event already
  always_comb begin
    event_mask               = '0;
    event_mask.command_error = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= flags_irq_level;
    end
  end

  assign set = (flags_irq_level & ~level_q & ~event_mask) | (flags_irq_level & event_mask);

  // a new event wins over a clear of the same bit
  assign status_d = (status_q & ~regs_irq_clear) | set;
  assign enable_d = regs_irq_enable.valid ? regs_irq_enable.data : enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      line_q   <= 1'b0;
    end else begin
      status_q <= status_d;
      line_q   <= (status_d & enable_d) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (regs_irq_enable.valid) begin
      enable_q <= regs_irq_enable.data;
    end
  end

  assign irq_regs_status = status_q;
  assign irq_regs_enable = enable_q;
  assign node_regs_irq   = line_q;

endmodule

module enf_node_irq_checker
  import enf_node_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [NodeIrqBits-1:0] set,
    input logic [NodeIrqBits-1:0] regs_irq_clear,
    input logic [NodeIrqBits-1:0] status_q,
    input logic [NodeIrqBits-1:0] enable_q,
    input logic                   line_q
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  logic                   running_q;
  logic [NodeIrqBits-1:0] previous_status_q;
  logic [NodeIrqBits-1:0] previous_set_q;
  logic [NodeIrqBits-1:0] previous_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q         <= 1'b0;
      previous_status_q <= '0;
      previous_set_q    <= '0;
      previous_clear_q  <= '0;
    end else begin
      running_q         <= 1'b1;
      previous_status_q <= status_q;
      previous_set_q    <= set;
      previous_clear_q  <= regs_irq_clear;
    end
  end

  // a new event stays set, also against a clear in the same cycle
  a_set_wins :
  assert property (running_q |-> (previous_set_q & ~status_q) == '0);

  // a bit falls only by a clear, and rises only by an event
  a_held_until_clear :
  assert property (running_q |-> (previous_status_q & ~previous_clear_q & ~status_q) == '0);

  a_rise_by_event :
  assert property (running_q |-> (status_q & ~previous_status_q & ~previous_set_q) == '0);

  a_clear_acts :
  assert property (running_q |-> (status_q & previous_clear_q & ~previous_set_q) == '0);

  // the line follows the enabled status
  a_line :
  assert property (line_q == ((status_q & enable_q) != '0));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_node_irq enf_node_irq_checker u_enf_node_irq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .set           (set),
    .regs_irq_clear(regs_irq_clear),
    .status_q      (status_q),
    .enable_q      (enable_q),
    .line_q        (line_q)
);

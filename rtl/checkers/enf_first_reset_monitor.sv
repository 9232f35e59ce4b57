module enf_first_reset_monitor (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen
);

  // nothing is checked before the first clock edge in reset, because the state is random until
  // then, also where a reset net starts low and has no falling edge in simulation
  initial reset_seen = 1'b0;

  // the flag samples the reset at the clock, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule

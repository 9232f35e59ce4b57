module enf_ingress_errors_checker
  import enf_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                ctrl_errors_clear,
    input logic                regs_ingress_clear_errors,
    // only the counters are read
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ingress_errors_t ingress_regs_errors
    /* verilator lint_on UNUSEDSIGNAL */
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned CounterCount = 5;

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  logic                                      running_q;
  logic                                      previous_clear_q;
  logic [CounterCount-1:0][CounterWidth-1:0] counters;
  logic [CounterCount-1:0][CounterWidth-1:0] previous_counters_q;
  logic                                      counted;

  assign counters = {
    ingress_regs_errors.header_errors,
    ingress_regs_errors.crc_errors,
    ingress_regs_errors.truncations,
    ingress_regs_errors.ownership_errors,
    ingress_regs_errors.framing_errors
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q           <= 1'b0;
      previous_clear_q    <= 1'b0;
      previous_counters_q <= '0;
    end else begin
      running_q           <= 1'b1;
      previous_clear_q    <= ctrl_errors_clear || regs_ingress_clear_errors;
      previous_counters_q <= counters;
    end
  end

  // one count a cycle at most, held at all ones
  for (genvar index = 0; index < CounterCount; index++) begin : g_counter
    a_step :
    assert property (running_q && !previous_clear_q |->
        counters[index] == previous_counters_q[index] ||
        {1'b0, counters[index]} == {1'b0, previous_counters_q[index]} + 1'b1);

    a_held_at_limit :
    assert property (running_q && !previous_clear_q && previous_counters_q[index] == '1 |->
        counters[index] == '1);

    a_after_clear :
    assert property (running_q && previous_clear_q |-> counters[index] <= CounterWidth'(1));
  end

  // counter indices as packed above, framing errors at 0
  assign counted = running_q && !previous_clear_q ? counters != previous_counters_q : 1'b0;

  c_header_error :
  cover property (counted && counters[4] != previous_counters_q[4]);

  c_crc_error :
  cover property (counted && counters[3] != previous_counters_q[3]);

  c_truncation :
  cover property (counted && counters[2] != previous_counters_q[2]);

  c_ownership_error :
  cover property (counted && counters[1] != previous_counters_q[1]);

  c_framing_error :
  cover property (counted && counters[0] != previous_counters_q[0]);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_ingress_errors enf_ingress_errors_checker u_enf_ingress_errors_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctrl_errors_clear        (ctrl_errors_clear),
    .regs_ingress_clear_errors(regs_ingress_clear_errors),
    .ingress_regs_errors      (ingress_regs_errors)
);

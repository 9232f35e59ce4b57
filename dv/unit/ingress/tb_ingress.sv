module tb_ingress;

  timeunit 1ns; timeprecision 1ps;

  // the benches clock at 10 ns and pass in about 100,000 cycles plus their random phase
  localparam longint unsigned DirectedCycles = 100_000;
  localparam longint unsigned RandomCycles = 400_000;
  localparam longint unsigned ClockPeriod = 10;

  bit          full_done;
  int unsigned full_errors;
  bit          reduced_done;
  int unsigned reduced_errors;

  // default build, and a reduced build without the stream port
  tb_ingress_bench #(
      .NODE_COUNT (64),
      .ENABLE_AXIS(1'b1)
  ) u_full (
      .done  (full_done),
      .errors(full_errors)
  );

  tb_ingress_bench #(
      .NODE_COUNT (8),
      .ENABLE_AXIS(1'b0)
  ) u_reduced (
      .done  (reduced_done),
      .errors(reduced_errors)
  );

  initial begin : watchdog
    longint unsigned random_cycles = RandomCycles;
    void'($value$plusargs("random_cycles=%d", random_cycles));
    #(2 * (DirectedCycles + random_cycles) * ClockPeriod);
    $display("TEST FAILED (timeout)");
    $fatal(1);
  end

  initial begin
    wait (full_done && reduced_done);
    if (full_errors == 0 && reduced_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", full_errors + reduced_errors);
    end
    $finish;
  end

endmodule

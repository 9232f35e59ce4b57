module tb_fuse;

  // a passing run takes about these cycles, the watchdog allows twice that
  localparam longint unsigned Target4Cycles = 4_000;
  localparam longint unsigned DirectedCycles = 570_000;
  localparam longint unsigned ImageCycles = 500;
  localparam longint unsigned CutCycles = 37_000;
  localparam longint unsigned ShapeCycles = 60_000;

  bit              full_finished;
  bit              reduced_finished;
  int unsigned     full_errors;
  int unsigned     reduced_errors;
  bit              clk;
  longint unsigned cycles;
  longint unsigned watchdog_limit;

  // every feature at 64 nodes, and eight nodes without the bira
  tb_fuse_bench #(
      .NODE_COUNT (64),
      .ENABLE_BIRA(1'b1),
      .NAME       ("full")
  ) u_full (
      .finished(full_finished),
      .errors  (full_errors)
  );

  tb_fuse_bench #(
      .NODE_COUNT (8),
      .ENABLE_BIRA(1'b0),
      .NAME       ("reduced")
  ) u_reduced (
      .finished(reduced_finished),
      .errors  (reduced_errors)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  initial begin
    string test_name;
    longint unsigned images;
    longint unsigned cuts;
    longint unsigned rounds;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("images=%d", images)) images = 40;
    if (!$value$plusargs("cuts=%d", cuts)) cuts = images / 2;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (test_name == "all") begin
      watchdog_limit = 2 * (DirectedCycles + images * ImageCycles + cuts * CutCycles);
    end else if (test_name == "reads") begin
      watchdog_limit = 2 * rounds * ShapeCycles;
    end else begin
      watchdog_limit = 2 * Target4Cycles;
    end
  end

  initial begin
    wait (full_finished && reduced_finished);
    if (full_errors == 0 && reduced_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", full_errors + reduced_errors);
    end
    $finish;
  end

endmodule

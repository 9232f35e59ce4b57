module tb_enf_sync;

  localparam int unsigned BenchCount = 3;

  logic        clk;
  logic        rst_n;
  logic        first_access;
  int unsigned cycles;
  int unsigned cycle_limit;

  int unsigned errors       [BenchCount];
  int unsigned changes_seen [BenchCount];
  int unsigned first_changes[BenchCount];

  tb_enf_sync_bench #(
      .WIDTH (1),
      .STAGES(2)
  ) u_bench_1x2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_access (first_access),
      .errors       (errors[0]),
      .changes_seen (changes_seen[0]),
      .first_changes(first_changes[0])
  );

  tb_enf_sync_bench #(
      .WIDTH (8),
      .STAGES(3)
  ) u_bench_8x3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_access (first_access),
      .errors       (errors[1]),
      .changes_seen (changes_seen[1]),
      .first_changes(first_changes[1])
  );

  tb_enf_sync_bench #(
      .WIDTH (4),
      .STAGES(2)
  ) u_bench_4x2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_access (first_access),
      .errors       (errors[2]),
      .changes_seen (changes_seen[2]),
      .first_changes(first_changes[2])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  initial begin
    int unsigned phases;
    int unsigned failures;

    cycles = 0;
    phases = 300;
    void'($value$plusargs("phases=%d", phases));
    cycle_limit = phases * 210 + 1000;
    first_access = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // traffic with resets in mid-cycle, released just after a rising edge
    for (int unsigned phase = 0; phase < phases; phase++) begin
      repeat ($urandom_range(5, 200)) @(posedge clk);
      #($urandom_range(1, 9));
      rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      first_access = 1'b1;
      #1 rst_n = 1'b1;
      @(posedge clk);
      #1 first_access = 1'b0;
    end
    repeat (5) @(posedge clk);

    failures = 0;
    for (int unsigned bench = 0; bench < BenchCount; bench++) begin
      failures += errors[bench];
      $display("bench %0d: %0d changes, %0d changes from the first cycle after reset", bench,
               changes_seen[bench], first_changes[bench]);
      if (changes_seen[bench] == 0 || first_changes[bench] == 0) begin
        $display("TEST FAILED: bench %0d saw no change or none after reset", bench);
        failures++;
      end
    end
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  end

endmodule

module tb_enf_fifo_sync;

  localparam int unsigned BenchCount = 4;

  logic              clk;
  logic              rst_n;
  logic        [1:0] profile;
  logic              first_access;
  int unsigned       cycles;
  int unsigned       cycle_limit;
  int unsigned       resets;

  int unsigned       errors       [BenchCount];
  int unsigned       pushes       [BenchCount];
  int unsigned       pops         [BenchCount];
  int unsigned       full_offers  [BenchCount];
  int unsigned       data_resets  [BenchCount];
  int unsigned       first_pushes [BenchCount];

  // one entry, power of two, odd depth, and the egress size
  tb_enf_fifo_sync_bench #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_bench_1x8 (
      .clk         (clk),
      .rst_n       (rst_n),
      .profile     (profile),
      .first_access(first_access),
      .errors      (errors[0]),
      .pushes      (pushes[0]),
      .pops        (pops[0]),
      .full_offers (full_offers[0]),
      .data_resets (data_resets[0]),
      .first_pushes(first_pushes[0])
  );

  tb_enf_fifo_sync_bench #(
      .DEPTH(4),
      .WIDTH(16)
  ) u_bench_4x16 (
      .clk         (clk),
      .rst_n       (rst_n),
      .profile     (profile),
      .first_access(first_access),
      .errors      (errors[1]),
      .pushes      (pushes[1]),
      .pops        (pops[1]),
      .full_offers (full_offers[1]),
      .data_resets (data_resets[1]),
      .first_pushes(first_pushes[1])
  );

  tb_enf_fifo_sync_bench #(
      .DEPTH(5),
      .WIDTH(8)
  ) u_bench_5x8 (
      .clk         (clk),
      .rst_n       (rst_n),
      .profile     (profile),
      .first_access(first_access),
      .errors      (errors[2]),
      .pushes      (pushes[2]),
      .pops        (pops[2]),
      .full_offers (full_offers[2]),
      .data_resets (data_resets[2]),
      .first_pushes(first_pushes[2])
  );

  tb_enf_fifo_sync_bench #(
      .DEPTH(96),
      .WIDTH(34)
  ) u_bench_96x34 (
      .clk         (clk),
      .rst_n       (rst_n),
      .profile     (profile),
      .first_access(first_access),
      .errors      (errors[3]),
      .pushes      (pushes[3]),
      .pops        (pops[3]),
      .full_offers (full_offers[3]),
      .data_resets (data_resets[3]),
      .first_pushes(first_pushes[3])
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

  // released just after a rising edge, as the reset synchronizer does
  task automatic reset_pulse(input int unsigned hold_cycles);
    #($urandom_range(1, 9));
    rst_n = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #1 rst_n = 1'b1;
    resets++;
    first_access = 1'b1;
    @(posedge clk);
    #1 first_access = 1'b0;
  endtask

  initial begin
    int unsigned phases;
    int unsigned failures;

    cycles = 0;
    resets = 0;
    phases = 400;
    void'($value$plusargs("phases=%d", phases));
    cycle_limit = phases * 700 + 1000;
    profile = 2'd0;
    first_access = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // traffic phases with resets in between
    for (int unsigned phase = 0; phase < phases; phase++) begin
      profile = 2'($urandom_range(3));
      repeat ($urandom_range(20, 600)) @(posedge clk);
      if ($urandom_range(3) == 0) begin
        reset_pulse($urandom_range(1, 4));
      end
    end
    repeat (5) @(posedge clk);

    failures = 0;
    for (int unsigned bench = 0; bench < BenchCount; bench++) begin
      failures += errors[bench];
      $display(
          "bench %0d: %0d pushes, %0d pops, %0d full offers, %0d resets with data, %0d first-cycle pushes",
          bench, pushes[bench], pops[bench], full_offers[bench], data_resets[bench],
          first_pushes[bench]);
      if (full_offers[bench] == 0 || data_resets[bench] == 0 || first_pushes[bench] == 0) begin
        $display("TEST FAILED: bench %0d missed full, reset with data or first-cycle push", bench);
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

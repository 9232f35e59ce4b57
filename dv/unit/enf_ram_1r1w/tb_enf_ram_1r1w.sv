module tb_enf_ram_1r1w;

  localparam int unsigned BenchCount = 6;

  logic              clk;
  logic              rst_n;
  logic        [1:0] profile;
  logic              first_access;
  int unsigned       cycles;
  int unsigned       cycle_limit;

  int unsigned       errors           [BenchCount];
  int unsigned       reads_checked    [BenchCount];
  int unsigned       collisions       [BenchCount];
  int unsigned       reads_after_reset[BenchCount];

  // flops up to 4,096 bits
  tb_enf_ram_1r1w_bench #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_bench_1x8 (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile          (profile),
      .first_access     (first_access),
      .errors           (errors[0]),
      .reads_checked    (reads_checked[0]),
      .collisions       (collisions[0]),
      .reads_after_reset(reads_after_reset[0])
  );

  tb_enf_ram_1r1w_bench #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_bench_16x8 (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile          (profile),
      .first_access     (first_access),
      .errors           (errors[1]),
      .reads_checked    (reads_checked[1]),
      .collisions       (collisions[1]),
      .reads_after_reset(reads_after_reset[1])
  );

  tb_enf_ram_1r1w_bench #(
      .DEPTH(96),
      .WIDTH(34)
  ) u_bench_96x34 (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile          (profile),
      .first_access     (first_access),
      .errors           (errors[2]),
      .reads_checked    (reads_checked[2]),
      .collisions       (collisions[2]),
      .reads_after_reset(reads_after_reset[2])
  );

  // macro tiles: one bank, three banks with two slices, two full banks
  tb_enf_ram_1r1w_bench #(
      .DEPTH(100),
      .WIDTH(48)
  ) u_bench_100x48 (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile          (profile),
      .first_access     (first_access),
      .errors           (errors[3]),
      .reads_checked    (reads_checked[3]),
      .collisions       (collisions[3]),
      .reads_after_reset(reads_after_reset[3])
  );

  tb_enf_ram_1r1w_bench #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_bench_300x70 (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile          (profile),
      .first_access     (first_access),
      .errors           (errors[4]),
      .reads_checked    (reads_checked[4]),
      .collisions       (collisions[4]),
      .reads_after_reset(reads_after_reset[4])
  );

  tb_enf_ram_1r1w_bench #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_bench_256x64 (
      .clk              (clk),
      .rst_n            (rst_n),
      .profile          (profile),
      .first_access     (first_access),
      .errors           (errors[5]),
      .reads_checked    (reads_checked[5]),
      .collisions       (collisions[5]),
      .reads_after_reset(reads_after_reset[5])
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
    first_access = 1'b1;
    @(posedge clk);
    #1 first_access = 1'b0;
  endtask

  initial begin
    int unsigned phases;
    int unsigned failures;

    cycles = 0;
    phases = 300;
    void'($value$plusargs("phases=%d", phases));
    cycle_limit = phases * 700 + 1000;
    profile = 2'd3;
    first_access = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // fill most of every array before the random phases
    repeat (1200) @(posedge clk);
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
      $display("bench %0d: %0d reads checked, %0d read-during-write, %0d first-cycle reads", bench,
               reads_checked[bench], collisions[bench], reads_after_reset[bench]);
      if (reads_checked[bench] == 0 || collisions[bench] == 0 || reads_after_reset[bench] == 0)
      begin
        $display("TEST FAILED: bench %0d missed reads, read-during-write or first-cycle reads",
                 bench);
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

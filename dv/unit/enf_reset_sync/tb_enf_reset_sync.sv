module tb_enf_reset_sync;

  logic        clk;
  logic        rst_n;
  logic        rst_sync_n;
  logic        rst_long_sync_n;
  logic        rst_released;
  logic        rst_long_released;

  int unsigned cycles;
  int unsigned cycle_limit;
  int unsigned errors;
  int unsigned edges_released;
  int unsigned releases;
  int unsigned short_pulses;
  int unsigned first_cycle_asserts;
  time         last_rise;

  enf_reset_sync u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n  (rst_sync_n),
      .rst_released(rst_released)
  );

  enf_reset_sync #(
      .STAGES(6)
  ) u_dut_long (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n  (rst_long_sync_n),
      .rst_released(rst_long_released)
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

  // reference: high from the second (sixth) rising edge with the input high
  always @(posedge clk) begin
    last_rise = $time;
    if (rst_sync_n != (edges_released >= 2)) begin
      $display("TEST FAILED: output %0b after %0d released edges at %0t", rst_sync_n,
               edges_released, $time);
      errors++;
    end
    if (rst_long_sync_n != (edges_released >= 6)) begin
      $display("TEST FAILED: six-stage output %0b after %0d released edges at %0t",
               rst_long_sync_n, edges_released, $time);
      errors++;
    end
    if (rst_released != (edges_released >= 2) || rst_long_released != (edges_released >= 6)) begin
      $display("TEST FAILED: release flags %0b %0b after %0d released edges at %0t", rst_released,
               rst_long_released, edges_released, $time);
      errors++;
    end
    if (rst_n) begin
      edges_released++;
      if (edges_released == 2) begin
        releases++;
      end
    end
  end

  // asserted with the input, without a clock
  always @(negedge rst_n) begin
    edges_released = 0;
    #1;
    if (rst_sync_n || rst_long_sync_n || rst_released || rst_long_released) begin
      $display("TEST FAILED: output still high 1 ns after reset at %0t", $time);
      errors++;
    end
  end

  // the output rises only on a clock edge
  always @(posedge rst_sync_n) begin
    if ($time != last_rise || !clk) begin
      $display("TEST FAILED: output rose away from a clock edge at %0t", $time);
      errors++;
    end
  end

  // keep input changes off the rising edge
  task automatic wait_off_edge(input int unsigned delay);
    #(delay);
    if ($time % 10 == 5) begin
      #1;
    end
  endtask

  initial begin
    int unsigned phases;
    int unsigned low_time;
    int unsigned high_time;

    cycles = 0;
    errors = 0;
    edges_released = 0;
    releases = 0;
    short_pulses = 0;
    first_cycle_asserts = 0;
    last_rise = 0;
    phases = 2000;
    void'($value$plusargs("phases=%d", phases));
    cycle_limit = phases * 8 + 100;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #24 rst_n = 1'b1;

    // pulses of random length at random times, some shorter than a cycle
    for (int unsigned phase = 0; phase < phases; phase++) begin
      high_time = $urandom_range(1, 60);
      low_time  = $urandom_range(1, 30);
      if (high_time < 10) begin
        short_pulses++;
      end
      wait_off_edge(high_time);
      rst_n = 1'b0;
      wait_off_edge(low_time);
      rst_n = 1'b1;

      // assert again in the first cycle after the output has been released
      if ($urandom_range(7) == 0) begin
        wait (rst_sync_n);
        #($urandom_range(1, 9));
        rst_n = 1'b0;
        first_cycle_asserts++;
        wait_off_edge($urandom_range(1, 30));
        rst_n = 1'b1;
      end
    end
    repeat (3) @(posedge clk);

    $display("%0d releases, %0d short pulses, %0d asserts right after release", releases,
             short_pulses, first_cycle_asserts);
    if (releases == 0 || short_pulses == 0 || first_cycle_asserts == 0) begin
      $display("TEST FAILED: missed releases, short pulses or asserts right after release");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

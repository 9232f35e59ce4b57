module tb_enf_sync_bench #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic first_access,

    output int unsigned errors,
    output int unsigned changes_seen,
    output int unsigned first_changes
);

  logic        [WIDTH-1:0] async_in;
  logic        [WIDTH-1:0] sync_out;

  logic        [WIDTH-1:0] sampled       [$];
  logic        [WIDTH-1:0] previous_out;
  int unsigned             since_release;

  enf_sync #(
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  initial begin
    errors = 0;
    changes_seen = 0;
    first_changes = 0;
    since_release = 0;
    async_in = '0;
    previous_out = '0;
  end

  // input changes away from the rising edge, in some cycles several times
  initial begin
    forever begin
      @(posedge clk);
      if ($urandom_range(2) == 0) begin
        #($urandom_range(1, 4));
        async_in = WIDTH'($urandom);
        if ($urandom_range(3) == 0) begin
          #($urandom_range(1, 4));
          async_in = WIDTH'($urandom);
        end
      end
    end
  end

  // a change in the first cycle after release
  always @(posedge rst_n) begin
    if (first_access) begin
      #($urandom_range(1, 3));
      async_in = WIDTH'($urandom) | WIDTH'(1);
    end
  end

  // the output is low at once when reset is asserted
  always @(negedge rst_n) begin
    #1;
    if (sync_out != '0) begin
      $display("TEST FAILED: sync %0dx%0d output %h after reset assert", WIDTH, STAGES, sync_out);
      errors++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sampled.delete();
      previous_out  = '0;
      since_release = 0;
      if (sync_out != '0) begin
        $display("TEST FAILED: sync %0dx%0d output %h in reset", WIDTH, STAGES, sync_out);
        errors++;
      end
    end else begin
      // the value sampled STAGES edges ago, zero until that many edges after release
      if (since_release < STAGES) begin
        if (sync_out != '0) begin
          $display("TEST FAILED: sync %0dx%0d output %h at edge %0d after release", WIDTH, STAGES,
                   sync_out, since_release);
          errors++;
        end
      end else if (sync_out != sampled[0]) begin
        $display("TEST FAILED: sync %0dx%0d output %h, expected %h", WIDTH, STAGES, sync_out,
                 sampled[0]);
        errors++;
      end else if (since_release == STAGES && sync_out != '0) begin
        first_changes++;
      end
      if (sync_out != previous_out) begin
        changes_seen++;
      end
      if (sampled.size() == STAGES) begin
        void'(sampled.pop_front());
      end
      sampled.push_back(async_in);
      previous_out = sync_out;
      since_release++;
    end
  end

endmodule

module tb_axis;
  import enf_pkg::*;

  localparam int unsigned CreditLimit = 96;
  localparam int unsigned ReportLimit = 10;
  // the egress is quiet for two cycles after its reset, so the first push comes no earlier
  localparam int unsigned EgressQuietCycles = 2;

  logic                           clk;
  logic                           rst_n;

  // stream ingress
  logic                           axis_in_tvalid;
  logic                           axis_in_tready;
  logic           [WordWidth-1:0] axis_in_tdata;
  logic                           axis_in_tlast;
  enf_port_word_t                 axis_ingress_word;
  logic                           ingress_axis_ready;
  logic                           off_in_tready;
  enf_port_word_t                 off_ingress_word;

  // stream egress
  enf_port_word_t                 egress_axis_word;
  logic                           axis_egress_ready;
  logic                           axis_out_tvalid;
  logic                           axis_out_tready;
  logic           [WordWidth-1:0] axis_out_tdata;
  logic                           axis_out_tlast;
  logic                           axis_ingress_credit;
  logic                           off_egress_ready;
  logic                           off_out_tvalid;
  logic           [WordWidth-1:0] off_out_tdata;
  logic                           off_out_tlast;
  logic                           off_ingress_credit;

  int unsigned                    errors;
  int unsigned                    cycles;
  int unsigned                    cycle_limit;
  int unsigned                    since_release;

  // traffic knobs
  int unsigned                    push_percent;
  int unsigned                    tready_percent;
  int unsigned                    tvalid_percent;
  int unsigned                    ingress_ready_percent;

  // egress side reference
  logic           [         32:0] out_expected          [$];
  logic           [         32:0] out_pushed            [$];
  int unsigned                    credits;
  int unsigned                    occupancy;
  bit                             handshake_previous;
  int unsigned                    push_cycle            [$];
  int unsigned                    out_words;
  int unsigned                    credit_pulses;
  int unsigned                    full_cycles;
  int unsigned                    max_occupancy;
  int unsigned                    latency_checks;

  // ingress side reference
  logic           [         32:0] in_sent               [$];
  logic           [         32:0] in_current;
  bit                             in_holding;
  int unsigned                    in_words;
  int unsigned                    in_waits;
  logic           [         31:0] sequence_number;

  int unsigned                    resets;
  int unsigned                    first_cycle_pushes;
  int unsigned                    first_cycle_transfers;

  enf_axis_in #(
      .ENABLE_AXIS(1'b1)
  ) u_axis_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .rst_released      (rst_n),
      .axis_in_tvalid    (axis_in_tvalid),
      .axis_in_tready    (axis_in_tready),
      .axis_in_tdata     (axis_in_tdata),
      .axis_in_tlast     (axis_in_tlast),
      .axis_ingress_word (axis_ingress_word),
      .ingress_axis_ready(ingress_axis_ready)
  );

  enf_axis_out #(
      .ENABLE_AXIS(1'b1)
  ) u_axis_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .egress_axis_word   (egress_axis_word),
      .axis_egress_ready  (axis_egress_ready),
      .axis_out_tvalid    (axis_out_tvalid),
      .axis_out_tready    (axis_out_tready),
      .axis_out_tdata     (axis_out_tdata),
      .axis_out_tlast     (axis_out_tlast),
      .axis_ingress_credit(axis_ingress_credit)
  );

  // the same units built without the port
  enf_axis_in #(
      .ENABLE_AXIS(1'b0)
  ) u_axis_in_off (
      .clk               (clk),
      .rst_n             (rst_n),
      .rst_released      (rst_n),
      .axis_in_tvalid    (axis_in_tvalid),
      .axis_in_tready    (off_in_tready),
      .axis_in_tdata     (axis_in_tdata),
      .axis_in_tlast     (axis_in_tlast),
      .axis_ingress_word (off_ingress_word),
      .ingress_axis_ready(ingress_axis_ready)
  );

  enf_axis_out #(
      .ENABLE_AXIS(1'b0)
  ) u_axis_out_off (
      .clk                (clk),
      .rst_n              (rst_n),
      .egress_axis_word   (egress_axis_word),
      .axis_egress_ready  (off_egress_ready),
      .axis_out_tvalid    (off_out_tvalid),
      .axis_out_tready    (axis_out_tready),
      .axis_out_tdata     (off_out_tdata),
      .axis_out_tlast     (off_out_tlast),
      .axis_ingress_credit(off_ingress_credit)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) begin
      $display("%0t ERROR %s", $time, message);
    end
  endfunction

  function automatic logic [32:0] next_word();
    sequence_number++;
    return {$urandom_range(4) == 0, sequence_number * 32'h9E37_79B9};
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  // checks at each edge, then new stimulus just after it
  always @(posedge clk) begin
    bit handshake;
    bit pushed;

    // ports built without the stream port stay quiet
    if (off_in_tready !== 1'b0 || off_ingress_word !== '0 || off_out_tvalid !== 1'b0 ||
        off_out_tdata !== '0 || off_out_tlast !== 1'b0 || off_ingress_credit !== 1'b0) begin
      fail("a port built without ENABLE_AXIS is not quiet");
    end

    if (!rst_n) begin
      if (axis_in_tready !== 1'b0 || axis_out_tvalid !== 1'b0 || axis_ingress_credit !== 1'b0) begin
        fail("stream port active in reset");
      end
      since_release = 0;
    end else begin
      since_release++;

      // ingress side: the word passes unchanged, and tready is the ingress ready
      if (axis_ingress_word !== {axis_in_tvalid, axis_in_tlast, axis_in_tdata}) begin
        fail("ingress word differs from the stream input");
      end
      if (axis_in_tready !== ingress_axis_ready) begin
        fail("tready differs from the ingress ready");
      end
      if (axis_in_tvalid && axis_in_tready) begin
        if (in_sent.size() == 0 || {axis_in_tlast, axis_in_tdata} !== in_sent[0]) begin
          fail("stream input transfer out of order");
        end else begin
          void'(in_sent.pop_front());
        end
        in_words++;
        in_holding = 1'b0;
        if (since_release == 1) begin
          first_cycle_transfers++;
        end
      end else if (axis_in_tvalid) begin
        in_waits++;
      end

      // egress side: credit one cycle after each word leaves
      if (axis_ingress_credit !== handshake_previous) begin
        fail($sformatf("credit %b after handshake %b", axis_ingress_credit, handshake_previous));
      end
      if (axis_ingress_credit) begin
        credit_pulses++;
        credits++;
      end
      if (!axis_out_tvalid && (axis_out_tdata !== '0 || axis_out_tlast !== 1'b0)) begin
        fail("axis_out data while tvalid is low");
      end
      handshake = axis_out_tvalid && axis_out_tready;
      if (handshake) begin
        if (out_expected.size() == 0) begin
          fail("word on axis_out that was never pushed");
        end else begin
          if ({axis_out_tlast, axis_out_tdata} !== out_expected[0]) begin
            fail($sformatf(
                 "axis_out %b %h, expected %h", axis_out_tlast, axis_out_tdata, out_expected[0]));
          end
          void'(out_expected.pop_front());
        end
        out_words++;
        occupancy--;
      end
      handshake_previous = handshake;

      // a word pushed into an empty store is offered two cycles later
      if (push_cycle.size() != 0 && push_cycle[0] + 2 == cycles) begin
        if (!axis_out_tvalid) begin
          fail("word pushed into an empty store not offered two cycles later");
        end
        latency_checks++;
        void'(push_cycle.pop_front());
      end

      pushed = egress_axis_word.valid;
      if (pushed) begin
        if (!axis_egress_ready) begin
          fail("egress push refused");
        end
        if (occupancy == 0) begin
          push_cycle.push_back(cycles);
        end
        out_expected.push_back({egress_axis_word.last, egress_axis_word.data});
        occupancy++;
        if (occupancy > max_occupancy) begin
          max_occupancy = occupancy;
        end
        if (occupancy == CreditLimit) begin
          full_cycles++;
        end
        if (since_release == EgressQuietCycles + 1) begin
          first_cycle_pushes++;
        end
      end
    end

    #1;

    // egress stand-in, limited by the credits as the ingress is
    egress_axis_word = '0;
    if (rst_n && since_release >= EgressQuietCycles && credits != 0 && $urandom_range(
            99
        ) < push_percent) begin
      egress_axis_word.valid = 1'b1;
      {egress_axis_word.last, egress_axis_word.data} = next_word();
      credits--;
    end
    axis_out_tready = $urandom_range(99) < tready_percent;

    // stream source, holding each word until it transfers
    if (!in_holding && $urandom_range(99) < tvalid_percent) begin
      in_current = next_word();
      in_sent.push_back(in_current);
      in_holding = 1'b1;
    end
    axis_in_tvalid = in_holding;
    {axis_in_tlast, axis_in_tdata} = in_holding ? in_current : {1'b0, 32'($urandom)};
    ingress_axis_ready = $urandom_range(99) < ingress_ready_percent;
  end

  // a core reset empties the store and the ingress returns to its full credit, while the stream
  // source keeps its word
  task automatic core_reset(input int unsigned hold_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #3;
    out_expected.delete();
    push_cycle.delete();
    credits = CreditLimit;
    occupancy = 0;
    handshake_previous = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic run_phase(input int unsigned length, input int unsigned push,
                           input int unsigned tready, input int unsigned tvalid,
                           input int unsigned ingress_ready);
    push_percent = push;
    tready_percent = tready;
    tvalid_percent = tvalid;
    ingress_ready_percent = ingress_ready;
    repeat (length) @(posedge clk);
  endtask

  initial begin
    int unsigned rounds;

    rounds = 200;
    void'($value$plusargs("rounds=%d", rounds));
    cycle_limit = rounds * 1200 + 20000;
    errors = 0;
    cycles = 0;
    sequence_number = $urandom;
    credits = CreditLimit;
    occupancy = 0;
    handshake_previous = 1'b0;
    in_holding = 1'b0;
    push_percent = 0;
    tready_percent = 0;
    tvalid_percent = 0;
    ingress_ready_percent = 0;
    egress_axis_word = '0;
    axis_out_tready = 1'b0;
    axis_in_tvalid = 1'b0;
    axis_in_tdata = '0;
    axis_in_tlast = 1'b0;
    ingress_axis_ready = 1'b0;

    // the reset falls after time zero, so every asynchronous reset sees an edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // pass-through, then a full store held by a stalled sink
    run_phase(2000, 60, 100, 60, 50);
    run_phase(400, 100, 0, 60, 50);
    if (occupancy != CreditLimit) begin
      fail($sformatf(
           "store holds %0d words with the sink stalled, expected %0d", occupancy, CreditLimit));
    end
    run_phase(400, 100, 100, 60, 50);
    run_phase(300, 0, 50, 0, 50);
    if (occupancy != 0 || credits != CreditLimit) begin
      fail($sformatf("%0d words left and %0d credits after draining", occupancy, credits));
    end

    // random traffic with resets in mid-traffic and pushes right after them
    for (int unsigned round = 0; round < rounds; round++) begin
      unique case ($urandom_range(
          7
      ))
        0: run_phase($urandom_range(50, 600), 100, $urandom_range(0, 10), 80, 80);
        1:
        run_phase($urandom_range(50, 600), $urandom_range(0, 100), $urandom_range(0, 100),
                  $urandom_range(0, 100), $urandom_range(0, 100));
        2: run_phase($urandom_range(50, 600), 100, 100, 100, 100);
        3: core_reset($urandom_range(1, 8));
        4: begin
          core_reset(1);
          run_phase($urandom_range(10, 100), 100, $urandom_range(0, 100), 100, 100);
        end
        default:
        run_phase($urandom_range(50, 600), $urandom_range(20, 90), $urandom_range(20, 90),
                  $urandom_range(20, 90), $urandom_range(20, 90));
      endcase
    end
    run_phase(400, 0, 100, 0, 100);
    if (occupancy != 0 || out_expected.size() != 0 || credits != CreditLimit) begin
      fail($sformatf("%0d words left and %0d credits at the end", occupancy, credits));
    end

    $display("out: %0d words, %0d credits, %0d cycles full, peak %0d, %0d latency checks",
             out_words, credit_pulses, full_cycles, max_occupancy, latency_checks);
    $display(
        "in: %0d words, %0d wait cycles; %0d resets, %0d pushes and %0d transfers at the first chance",
        in_words, in_waits, resets, first_cycle_pushes, first_cycle_transfers);
    if (out_words == 0 || full_cycles == 0 || in_words == 0 || in_waits == 0 ||
        first_cycle_pushes == 0 || first_cycle_transfers == 0 || latency_checks == 0) begin
      fail("a case was not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

module tb_enf_fifo_sync_bench #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] profile,
    input logic       first_access,

    output int unsigned errors,
    output int unsigned pushes,
    output int unsigned pops,
    output int unsigned full_offers,
    output int unsigned data_resets,
    output int unsigned first_pushes
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic                         push_valid;
  logic                         push_ready;
  logic        [     WIDTH-1:0] push_data;
  logic                         pop_valid;
  logic                         pop_ready;
  logic        [     WIDTH-1:0] pop_data;
  logic        [CountWidth-1:0] count;

  logic        [     WIDTH-1:0] model         [$];
  logic                         push_taken;
  int unsigned                  since_release;

  enf_fifo_sync #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  initial begin
    errors = 0;
    pushes = 0;
    pops = 0;
    full_offers = 0;
    data_resets = 0;
    first_pushes = 0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    push_taken = 1'b0;
    since_release = 0;
  end

  // producer and consumer, driven on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      push_valid = 1'b0;
      pop_ready  = 1'b0;
    end else begin
      if (!push_valid || push_taken) begin
        unique case (profile)
          2'd0: push_valid = chance(50);
          2'd1: push_valid = chance(90);
          2'd2: push_valid = chance(15);
          default: push_valid = 1'b1;
        endcase
        push_data = random_word();
      end
      unique case (profile)
        2'd0: pop_ready = chance(50);
        2'd1: pop_ready = chance(10);
        2'd2: pop_ready = chance(90);
        default: pop_ready = 1'b1;
      endcase
      if (first_access) begin
        if (!push_valid) begin
          push_valid = 1'b1;
          push_data  = random_word();
        end
        pop_ready = 1'b1;
      end
    end
  end

  // reference queue, checked on the rising edge
  always @(posedge clk) begin
    push_taken = 1'b0;
    if (!rst_n) begin
      if (model.size() != 0) begin
        data_resets++;
      end
      model.delete();
      since_release = 0;
      if (push_ready || pop_valid) begin
        $display("TEST FAILED: fifo %0dx%0d open in reset", DEPTH, WIDTH);
        errors++;
      end
    end else begin
      if (32'(count) != model.size()) begin
        $display("TEST FAILED: fifo %0dx%0d count %0d, expected %0d", DEPTH, WIDTH, count,
                 model.size());
        errors++;
      end
      if (pop_valid != (model.size() != 0)) begin
        $display("TEST FAILED: fifo %0dx%0d pop_valid %0b with %0d entries", DEPTH, WIDTH,
                 pop_valid, model.size());
        errors++;
      end
      // ready is low for the first cycle after reset and while full
      if (push_ready != (since_release != 0 && model.size() < DEPTH)) begin
        $display("TEST FAILED: fifo %0dx%0d push_ready %0b with %0d entries, cycle %0d", DEPTH,
                 WIDTH, push_ready, model.size(), since_release);
        errors++;
      end
      if (pop_valid && model.size() != 0 && pop_data != model[0]) begin
        $display("TEST FAILED: fifo %0dx%0d pop_data %h, expected %h", DEPTH, WIDTH, pop_data,
                 model[0]);
        errors++;
      end
      if (push_valid && model.size() == DEPTH) begin
        full_offers++;
      end

      if (pop_valid && pop_ready && model.size() != 0) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
        push_taken = 1'b1;
        pushes++;
        if (since_release == 1) begin
          first_pushes++;
        end
      end
      since_release++;
    end
  end

endmodule

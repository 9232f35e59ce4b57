module tb_enf_ram_1r1w_bench #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] profile,
    input logic       first_access,

    output int unsigned errors,
    output int unsigned reads_checked,
    output int unsigned collisions,
    output int unsigned reads_after_reset
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                        rd_en;
  logic        [AddrWidth-1:0] rd_addr;
  logic        [    WIDTH-1:0] rd_data;
  logic                        wr_en;
  logic        [AddrWidth-1:0] wr_addr;
  logic        [    WIDTH-1:0] wr_data;

  logic        [    WIDTH-1:0] model         [DEPTH];
  logic                        written       [DEPTH];
  logic                        expect_valid;
  logic        [    WIDTH-1:0] expect_data;
  logic        [AddrWidth-1:0] expect_addr;
  int unsigned                 since_release;

  enf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // a few hot addresses at both ends of the array, so that reads meet writes
  function automatic logic [AddrWidth-1:0] random_addr(input logic hot);
    int unsigned addr;
    if (hot) begin
      addr = $urandom_range(3);
      if ($urandom_range(1) == 1) begin
        addr = DEPTH - 1 - addr;
      end
    end else begin
      addr = $urandom_range(DEPTH - 1);
    end
    return AddrWidth'(addr % DEPTH);
  endfunction

  initial begin
    errors = 0;
    reads_checked = 0;
    collisions = 0;
    reads_after_reset = 0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    expect_valid = 1'b0;
    since_release = 0;
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      written[addr] = 1'b0;
    end
  end

  // the enables of a user in reset are low at once
  always @(negedge rst_n) begin
    rd_en = 1'b0;
    wr_en = 1'b0;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      unique case (profile)
        2'd0: begin
          rd_en   = $urandom_range(1) == 1;
          rd_addr = random_addr(1'b0);
          wr_en   = $urandom_range(1) == 1;
          wr_addr = random_addr(1'b0);
        end
        2'd1: begin
          rd_en   = $urandom_range(3) != 0;
          rd_addr = random_addr(1'b1);
          wr_en   = $urandom_range(3) != 0;
          wr_addr = random_addr(1'b1);
        end
        2'd2: begin
          rd_en   = 1'b1;
          rd_addr = random_addr(1'b1);
          wr_en   = 1'b1;
          wr_addr = rd_addr;
        end
        default: begin
          rd_en   = $urandom_range(7) == 0;
          rd_addr = random_addr(1'b0);
          wr_en   = 1'b1;
          wr_addr = random_addr(1'b0);
        end
      endcase
      wr_data = random_word();
      if (first_access) begin
        rd_en   = 1'b1;
        rd_addr = random_addr(1'b1);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_valid  = 1'b0;
      since_release = 0;
    end else begin
      // read data is defined only in the cycle after the read
      if (expect_valid) begin
        reads_checked++;
        if (rd_data !== expect_data) begin
          $display("TEST FAILED: ram %0dx%0d address %0d read %h, expected %h", DEPTH, WIDTH,
                   expect_addr, rd_data, expect_data);
          errors++;
        end
      end

      // a read meeting a write on its address returns the old word
      expect_valid = rd_en && written[rd_addr];
      expect_data  = model[rd_addr];
      expect_addr  = rd_addr;
      if (rd_en && wr_en && rd_addr == wr_addr && written[rd_addr]) begin
        collisions++;
      end
      if (rd_en && written[rd_addr] && since_release == 0) begin
        reads_after_reset++;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
      since_release++;
    end
  end

endmodule

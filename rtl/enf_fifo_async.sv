module enf_fifo_async #(
    parameter  int unsigned DEPTH        = 8,
    parameter  int unsigned WIDTH        = 32,
    localparam int unsigned CountWidth   = $clog2(DEPTH + 1),
    localparam int unsigned PointerWidth = $clog2(DEPTH) + 1
) (
    // write side
    input  logic                  write_clk,
    input  logic                  write_rst_n,
    input  logic                  push_valid,
    output logic                  push_ready,
    input  logic [     WIDTH-1:0] push_data,
    output logic [CountWidth-1:0] write_count,

    // read side
    input  logic             read_clk,
    input  logic             read_rst_n,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data
);

  localparam int unsigned AddressWidth = PointerWidth - 1;
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [       WIDTH-1:0] entry_q              [DEPTH];

  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] write_pointer_d;
  logic [PointerWidth-1:0] write_gray_q;
  logic [PointerWidth-1:0] write_read_gray_sync;
  logic [PointerWidth-1:0] write_read_pointer;
  logic [PointerWidth-1:0] write_level;
  logic                    write_ready_q;
  logic                    push_fire;

  logic [PointerWidth-1:0] read_pointer_q;
  logic [PointerWidth-1:0] read_pointer_d;
  logic [PointerWidth-1:0] read_gray_q;
  logic [PointerWidth-1:0] read_write_gray_sync;
  logic [PointerWidth-1:0] read_write_pointer;
  logic                    read_head_valid_q;
  logic                    read_head_valid_d;
  logic [       WIDTH-1:0] read_head_data_q;
  logic [       WIDTH-1:0] read_head_data_d;
  logic                    read_head_enable;
  logic                    pop_fire;

  function automatic logic [PointerWidth-1:0] to_gray(input logic [PointerWidth-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic logic [PointerWidth-1:0] from_gray(input logic [PointerWidth-1:0] gray);
    logic [PointerWidth-1:0] binary;
    binary[PointerWidth-1] = gray[PointerWidth-1];
    for (int bit_index = PointerWidth - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  // write side
  assign write_read_pointer = from_gray(write_read_gray_sync);
  assign write_level = write_pointer_q - write_read_pointer;
  assign write_count = CountWidth'(write_level);
  assign push_ready = write_ready_q && write_count != FullCount;
  assign push_fire = push_valid && push_ready;
  assign write_pointer_d = write_pointer_q + 1'b1;

  always_ff @(posedge write_clk) begin
    if (push_fire) begin
      entry_q[write_pointer_q[AddressWidth-1:0]] <= push_data;
    end
  end

  always_ff @(posedge write_clk or negedge write_rst_n) begin
    if (!write_rst_n) begin
      write_pointer_q <= '0;
      write_gray_q    <= '0;
    end else if (push_fire) begin
      write_pointer_q <= write_pointer_d;
      write_gray_q    <= to_gray(write_pointer_d);
    end
  end

  // ready is a flop so that it stays low through reset and for the first cycle after
  always_ff @(posedge write_clk or negedge write_rst_n) begin
    if (!write_rst_n) begin
      write_ready_q <= 1'b0;
    end else if (!write_ready_q) begin
      write_ready_q <= 1'b1;
    end
  end

  enf_sync #(
      .WIDTH(PointerWidth)
  ) u_read_pointer_sync (
      .clk     (write_clk),
      .rst_n   (write_rst_n),
      .async_in(read_gray_q),
      .sync_out(write_read_gray_sync)
  );

  // read side
  enf_sync #(
      .WIDTH(PointerWidth)
  ) u_write_pointer_sync (
      .clk     (read_clk),
      .rst_n   (read_rst_n),
      .async_in(write_gray_q),
      .sync_out(read_write_gray_sync)
  );

  assign read_write_pointer = from_gray(read_write_gray_sync);

  // the head entry stays allocated while it waits in the output register, so the fifo holds
  // DEPTH words in all, and an entry is read only once its write is visible here
  assign pop_fire = read_head_valid_q && pop_ready;
  assign read_pointer_d = read_pointer_q + PointerWidth'(pop_fire);
  assign read_head_valid_d = read_write_pointer != read_pointer_d;
  assign read_head_data_d = read_head_valid_d ? entry_q[read_pointer_d[AddressWidth-1:0]] : '0;
  assign read_head_enable = pop_fire || !read_head_valid_q;

  always_ff @(posedge read_clk or negedge read_rst_n) begin
    if (!read_rst_n) begin
      read_pointer_q <= '0;
      read_gray_q    <= '0;
    end else if (pop_fire) begin
      read_pointer_q <= read_pointer_d;
      read_gray_q    <= to_gray(read_pointer_d);
    end
  end

  always_ff @(posedge read_clk or negedge read_rst_n) begin
    if (!read_rst_n) begin
      read_head_valid_q <= 1'b0;
      read_head_data_q  <= '0;
    end else if (read_head_enable) begin
      read_head_valid_q <= read_head_valid_d;
      read_head_data_q  <= read_head_data_d;
    end
  end

  assign pop_valid = read_head_valid_q;
  assign pop_data  = read_head_data_q;

endmodule
